Synthesis and layout
====================

The shipped build (Z = 304, P = 16) is synthesized at 480 MHz onto the ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 C), with the fakeram Liberty files standing in for the macros. Every RAM goes through ``brd_ram_sp``, which tiles an array of more than 4,096 bits over the one macro type that needs the fewest macros and builds a smaller one from flops. Registers keep their source names and polarity, so the equivalence check can pair them one to one. Layout runs on a smaller build (Z = 32, P = 8) through the stock OpenROAD flow. The tools behind each make target, and their versions, are listed in ``tools/README.rst``.

Constraints
-----------

``syn/brd_top.sdc`` holds the constraints of synthesis, in ps and fF. Every data port gets a maximum and a minimum delay against ``clk``.

=========================  ==========================  =====================================
constraint                 value                       ports
=========================  ==========================  =====================================
clock ``clk``              2,083 ps (480 MHz)          ``clk``
input delay, maximum       625 ps (30% of the period)  every input but ``clk`` and ``rst_n``
input delay, minimum       50 ps                       the same
output delay, maximum      625 ps                      every output
output delay, minimum      -20 ps                      every output
driving cell               ``BUFx2_ASAP7_75t_R``       the timed inputs
load                       2 fF                        every output
=========================  ==========================  =====================================

The minimum input delay stands for the shortest path from a flop of the neighbouring block, and the minimum output delay for 20 ps of hold time at the receiving flop. A path from an input straight to an output gets the remaining 40% of the period. The APB response was such a path until it was registered in the setup phase (see below).

``rst_n`` gets no delay in synthesis. It feeds only the two flops of ``brd_rst_sync``, and an untimed input tells synthesis to leave the gates in front of a synchronizer alone. Before placement we time the data pins only, because the reset tree behind the synchronizer is not yet buffered. The layout constraints (``syn/pnr/brd_top.sdc``) read the same file, count the port delays from the clock's arrival inside the block (see Port timing below) and add the delays of ``rst_n`` into the two synchronizer flops. The recovery and removal checks of the reset tree are reported at every stage of the layout. There are no false paths and no multicycle paths.

Results at the shipped size
---------------------------

``make synth`` writes the netlist and its log to ``build/syn``, and ``make synth-report`` prints the figures below from them. The slack is the worst setup slack at the slow corner with ideal clocks and wires estimated by fan-out, before any buffering or sizing. Synthesis also estimates the slack after a layout's repair, which is given beside it. The table holds the runs before and after the repairs of the next section, the run with the counters one cycle behind the output port, the two attempts with the counters split into halves, the first run with a write stage of its own for each channel buffer, and the RTL as it ships, which meets 480 MHz.

===============================================  ==============  ===============  ==============  ==============  ==============  ==============  ==============  =====================
figure                                           first run       second run       late counters   counter halves  split counters  buffer writes   shipped RTL     make target
===============================================  ==============  ===============  ==============  ==============  ==============  ==============  ==============  =====================
worst setup slack, before repair                 -206.5 ps       -257.3 ps        -102.0 ps       -56.3 ps        +32.0 ps        -77.8 ps        +240.2 ps       ``make synth``
total negative slack, before repair              -1,065.6 ps     -24,108.2 ps     -1,626.9 ps     -510.1 ps       0               -318.9 ps       0               ``make synth``
worst setup slack, estimate after layout repair  +4 ps           -133 ps          +9 ps           +4 ps           +11 ps          +1 ps           +10 ps          ``make synth``
cells                                            1,083,777       1,079,075        1,076,812       1,076,790       1,076,588       1,077,410       1,078,413       ``make synth``
registers                                        178,824         180,733          180,735         180,738         180,738         181,140         181,140         ``make synth``
area                                             806,881 um2     807,494 um2      807,488 um2     807,524 um2     807,516 um2     807,644 um2     807,770 um2     ``make synth``
area of the macros                               661,919 um2     661,919 um2      661,919 um2     661,919 um2     661,919 um2     661,919 um2     661,919 um2     ``make synth-report``
fakeram7_256x256                                 208             208              208             208             208             208             208             ``make synth-report``
fakeram7_64x256                                  59              59               59              59              59              59              59              ``make synth-report``
CPU time                                         274 s           255 s            270 s           421 s           427 s           417 s           388 s           ``make synth``
peak memory                                      4.4 GB          4.8 GB           4.8 GB          4.2 GB          4.2 GB          4.1 GB          4.1 GB          ``make synth``
===============================================  ==============  ===============  ==============  ==============  ==============  ==============  ==============  =====================

The first run took six minutes of wall time and the second 81 s. The two runs on the split counters took about 10 and 9 minutes with four threads, under a heavy load from other jobs. All ran on a shared 8-core machine. The macros, and the registers that are left, sit in these units:

=========  ============================  =========================================================  =========
unit       array                         organization                                               macros
=========  ============================  =========================================================  =========
brd_in     channel buffers               3 buffers x 16 banks of 570 x 94 bits, 3 macros each       144 fakeram7_256x256
brd_mem    APP                           16 lanes x 2 sub-banks of 285 x 128 bits, 2 macros each    64 fakeram7_256x256
brd_mem    row state                     16 lanes of 57 x 454 bits, 2 macros each                   32 fakeram7_64x256
brd_vnu    extrinsic buffer              3 banks of 30 x 2,112 bits, 9 macros each                  27 fakeram7_64x256
=========  ============================  =========================================================  =========

The registers of the shipped RTL were counted by instance name in the netlist of ``make synth``. The two of brd_rst_sync are left out.

=========  ===========  ===========  ===========
unit       first run    second run   shipped RTL
=========  ===========  ===========  ===========
brd_cnu    59,344       59,344       59,344
brd_vnu    44,328       44,328       44,328
brd_out    34,623       34,656       34,661
brd_mem    22,079       22,079       22,079
brd_term   17,850       19,726       19,726
brd_in     412          412          814
brd_sched  186          186          186
=========  ===========  ===========  ===========

Each bank of the extrinsic buffer is one array of all P lanes at one address, EXT_DEPTH words of P x 132 bits, so the 190,000 bits of T that would otherwise be flops are held in 27 macros. Most of the registers of brd_out are the hard-decision staging (32,832 bits), and most of those of brd_cnu and brd_vnu are pipeline stages of the lanes. The 1,909 registers that the second run adds are the row and buffer selects of the load-array read with its forwarding stage in brd_term (1,876) and the APB response in brd_out (33). The counter halves add three, one carry flag for each counter. The write stage of each channel buffer adds 402 registers in brd_in, because each of the three buffers now has its own 202 (valid, word, pair and the two symbols) in place of one shared set of 204.

The APP words lost their stored hard decision and are 128 bits wide. A 285-word sub-bank still needs two fakeram7_256x256, which use 28% of their bits. The channel buffers use 27% of theirs and take 50% of the block's area, so they are the first place to look for area.

Paths that miss 480 MHz
-----------------------

In the first run every path that missed the clock before repair lay in one stage of ``brd_term_load``. The five worst ended at ``rise_s9`` and ``fall_s9`` (-206.5, -204.1, -197.5, -146.6 and -144.2 ps) and started at ``rows_pipe[8]``. In stage 8 each of the six symbols of a beat read its old syndrome value out of the load array of its buffer by row index, which is a 3-way buffer select and a 304-way row select of 4 bits, then XORed the update into it and tested both values for zero. The row decode alone was a 9-bit compare against 304 constants, and synthesis built the select as a long chain behind it, so the stage held about 35 levels of logic. At Z = 32 the same stage is short and the layout closes.

The repair keeps the latency. In stage 7 each symbol's row is decoded into a one-hot select of Z bits, which is registered beside a one-hot buffer select, so the read in stage 8 is an AND-OR tree over the three arrays with no compare in front of it. At that point the array does not yet hold the write of the beat one stage ahead. Its values are forwarded when its buffer and one of its two rows match, and its clear is forwarded when it is the first beat of a sector. Both are registered beside the read and applied in stage 9, which is left with two XORs, a select and the zero tests. The last update of a sector still reaches the array and the count in the same cycle as before, so the sector-loaded event keeps its delay.

The APB response was the worst endpoint of the layout at Z = 32 (see below). It is now decoded in the setup phase, when PADDR, PWRITE, PWDATA and PSTRB are already valid, and registered, so PRDATA and PSLVERR leave from flops in the access phase without a wait state. The response flops hold zero outside the access phase. They have no reset and load in every cycle, so an access that waits out a reset still answers with the reset values. A counter read captures the count that the access phase holds, which is the current count plus a status beat that the counters take in the setup cycle, and STATUS is sampled in the setup cycle. Writes still take effect at the end of the access phase.

Neither of the two repaired paths is among the five worst endpoints of the second run, but that run missed the clock by 257.3 ps on a path that the APB change brought in. It started at ``m_axis_tready`` and ended at the counters of ``brd_out_regs``, because the count ahead of the setup phase was written as the count plus the status beat. A run with the status beat selecting between the count and its increment still missed by 388 ps on the same path, since the accept depends on ``m_axis_tready``, which arrives at 30% of the period. The counters now take the status beat one cycle after it is accepted (``count_done`` in ``brd_out``), so the handshake no longer reaches them.

With the counters one cycle behind, the run still missed by 102.0 ps. Every one of its worst endpoints was a bit of ``sector_count``, on a path from ``count_done`` through the 32-bit increment, which synthesis built as a ripple chain of about 30 gates, and the select of the clear. Each counter is now two halves of 16 bits with an increment each. The low half keeps a flag in a flop that it holds all ones, which is set when it counts from all ones but one, and the carry into the high half is that flag and the status beat. The high half therefore steps in the same cycle as the low half wraps, and the count never lags behind a single 32-bit counter, so reads and clears see exactly the counts they did before.

The first attempt with the halves missed by 56.3 ps, with a total of -510.1 ps. The five worst endpoints were bits of the high half of the failure counter (``count_high[1]``), on a path from ``apb_paddr`` through the address decode, the read select of all registers, the merged word of a write and its legality check, to the clear, which fans out to the 99 flops of the counters. The read select sits in that path because bytes with PSTRB low keep their value. CTRL reads zero above RETRY_EN, so its merged word there is the strobed write data, and the clear is now decoded from that and the address alone. The legality check of CTRL uses the same term. The clear still takes effect at the end of the access phase.

The second attempt met 480 MHz before repair with 32.0 ps to spare and no negative slack. We made two attempts at the clock after the counters moved one cycle behind the output, and the second met it. The five worst endpoints of that run all lie in brd_mem, on the channel-buffer read address of a command from brd_sched, through the lookup of the address tables and the add of the group in ``brd_mem_addr``:

==============================  ===========================  ==========  =====================
endpoint                        startpoint                   slack       make target
==============================  ===========================  ==========  =====================
``u_mem.mem_in_rd_addr[7]``     ``u_sched.sched_cmd[26]``    +32.0 ps    ``make synth-report``
``u_mem.mem_in_rd_addr[127]``   ``u_sched.sched_cmd[26]``    +34.0 ps    ``make synth-report``
``u_mem.mem_in_rd_addr[47]``    ``u_sched.sched_cmd[26]``    +34.1 ps    ``make synth-report``
``u_mem.mem_in_rd_addr[67]``    ``u_sched.sched_cmd[26]``    +34.1 ps    ``make synth-report``
``u_mem.mem_in_rd_addr[107]``   ``u_sched.sched_cmd[26]``    +34.2 ps    ``make synth-report``
==============================  ===========================  ==========  =====================

Each channel buffer then got its own write stage in brd_in, so that the write data of the layout no longer fan out to the macros of all three buffers (see the layout below). The first run of that RTL missed 480 MHz by 77.8 ps (-318.9 ps in all) on a path that does not pass through brd_in. It ran from ``mem_vnu_cmd`` of brd_mem, which drives about 40 loads, into ``group_factor_q`` of both ``brd_vnu_coef`` instances, where the step of the (layer, column) table fed the power table in series. The same path had +169.4 ps in the run before, with stronger cells on the command register and its inverter, so the miss came from the sizing of a path that had little to spare. ``brd_vnu_coef`` now reads the group factor as a row of 16 powers per (layer, column), selected by the residue of the group, so that the two lookups run side by side and only the residue select follows them. The function is unchanged. The RTL as it ships meets 480 MHz before repair with 240.2 ps to spare, and its worst endpoints are a flag of the register counters and the channel-buffer read addresses:

==================================  ==========  =====================
endpoint                            slack       make target
==================================  ==========  =====================
``u_out.u_regs.count_low_full[0]``  +240.2 ps   ``make synth-report``
``u_mem.mem_in_rd_addr[19]``        +257.5 ps   ``make synth-report``
``u_mem.mem_in_rd_addr[99]``        +261.6 ps   ``make synth-report``
==================================  ==========  =====================

Synthesis names the path from ``retire_ctx_q`` of brd_vnu to ``retire_app_addr_r1`` of brd_mem as the worst after its estimate of a layout's repair, with 10 ps to spare, and the shipped size has not been laid out, so that margin is an estimate only. The netlist check of ``make synth-report`` (``scripts/write_copies.py``) finds the 202 write registers of each buffer by name and traces every input pin of the 144 channel-buffer macros back to the registers of its own buffer.

Layout at Z = 32, P = 8
-----------------------

``make pnr`` synthesizes the shipped RTL with the configuration package of ``dv/cfg/z32_p8.f`` under ``syn/brd_top.sdc``, then hands the netlist to the stock flow with ``syn/pnr/config.mk`` and the layout constraints of ``syn/pnr/brd_top.sdc``. The work folder is ``build/pnr``, and the routed netlist, which the equivalence check reads, is ``build/pnr/results/asap7/brd_top/base/6_final.v``. At this size the shipped RTL has 440,508 cells, 72,548 registers and 95 fakeram7_64x256 (48 channel-buffer banks, 16 APP sub-banks, 16 row-state lanes and 15 extrinsic banks), with a worst slack of +274.3 ps before repair (``make pnr``). The registers include one copy of the last write registers of brd_in for each channel buffer, so a write-data net reaches only the eight macros of one symbol slot of one buffer. Past 40,000 cells a block may be laid out at a reduced size or unit by unit. Z = 32, P = 8 is that reduced size, and the router takes the whole block in under an hour on four cores, so we do not split it into units.

The flow reads both ASAP7 corners (WC and BC) at every stage. Hold repair aims 20 ps past zero (``HOLD_SLACK_MARGIN``) after clock tree synthesis and again on the global routes. After detailed routing a hook repairs timing once more on extracted wires and reroutes what it changed, aiming 10 ps past zero for hold. Every step estimates its wires from the platform's extraction rules, the rules of the sign-off extraction (``LAYER_PARASITICS_FILE``, see ``tools/README.rst``), so that all steps time the same tree.

Floorplan
~~~~~~~~~

The die is 721.92 um square with a core margin of 1.08 um, the size that 40% utilization gave in the earlier layouts. It is now set as a fixed area (``DIE_AREA`` and ``CORE_AREA``), because the macros are placed at absolute positions. The flow reports 40% utilization for it. The macros take about 70% of the cell area, so the standard cells are spread thinly between them.

A fakeram7_64x256 is 33.25 um wide and 46.8 um tall, and all 521 of its signal pins sit on M4 along its left edge, one on every M4 track from ``rd_out[0]`` at the bottom to ``clk`` at the top. The earlier layouts let the automatic macro placer arrange the 95 macros with a halo of 2 um, which left channels of about 4 um between pin edges. The write data of the channel buffers could not be routed there (see Results below).

The macros are now placed by ``syn/pnr/macro_place.tcl`` (``MACRO_PLACEMENT_TCL``), which leaves the automatic placer nothing to do. They stand in pairs of columns, four macros high, with the pin edges of a pair facing each other across a channel of 51.4 um. The left column of a pair is mirrored (MY). Stacked macros are 2.16 um apart, and neighbouring pairs stand back to back, 1.3 um apart. Six pairs fill a band of 193.7 um along the top of the core and six more a band along the bottom. The middle band, 328 um tall and the full width of the core, and the rows in the channels hold the standard cells.

======  =======  =====================================  ==============================================
band    pairs    macros                                 grouping
======  =======  =====================================  ==============================================
top     1 and 2  channel buffer 0, 16 banks             even banks in pair 1, odd banks in pair 2
top     3 and 4  channel buffer 1, 16 banks             as buffer 0
top     5 and 6  channel buffer 2, 16 banks             as buffer 0
bottom  1 and 2  row state, 8 lanes of 2 macros         lanes 0 to 3, then 4 to 7
bottom  3 and 4  APP, 8 banks of 2 sub-banks            banks 0 to 3, then 4 to 7
bottom  5 and 6  extrinsic buffer, 3 banks of 5 macros  by data slice, the 3 banks of a slice together
======  =======  =====================================  ==============================================

Pairs are counted from the left. The write data of a channel buffer comes from one symbol slot for the even banks and from the other for the odd banks, so the eight write pins of one bit face a single channel and the net runs straight along it. Bank 2j + slot sits in the same row in all three buffers, so the three copies of a bank that the read select joins lie side by side. The two macros of a row-state lane or of an APP bank share their address and sit across one channel in the same row. The three extrinsic banks take the same write data, so the macros of one data slice are kept together.

Rows and power stripes keep 4 um from the sides of a macro (``MACRO_ROWS_HALO_X``), which leaves the first 4 um of a channel to the pins' own wires and vias, and 2 um from its top and bottom. No row fits between two stacked macros or two pairs, and the narrowest row segment, in a channel, is 43.4 um, so every segment gets its tap cells.

Port timing
~~~~~~~~~~~

The neighbouring blocks launch our inputs and capture our outputs from a clock tree like ours. In the layout every input and output delay therefore counts from the arrival of ``clk`` at one reference pin inside our block, the clock pin of the last flop of the reset synchronizer (``u_rst_sync.rst_n_sync_q``). That arrival follows our own tree at each corner and in each search, so the neighbours' clock moves with ours. Before clock tree synthesis the clock is ideal, and the ports see it at time 0 like every register. The delays are those of synthesis, and ``rst_n`` is timed like the other inputs into the two flops of the reset synchronizer.

With R the arrival at the reference pin, an input leaves the neighbour between R + 50 ps and R + 625 ps and is captured at the tree's arrival at our register. An output must reach the port by 2,083 + R - 625 ps for setup and no earlier than R + 20 ps for hold. The timer gives the pin an early and a late arrival, and each search takes the one that is harder for its check: the late arrival for the launch of an input in the max search and for the capture of an output in the min search, and the early arrival for the other two.

In the layout of the results below the reference pin sees the clock at 646.7 ps (early) to 668.3 ps (late) at WC, and our registers at 631.0 to 721.7 ps. An output must then reach the port by 2,083 + 646.7 - 625 = 2,104.7 ps. So an input path and an output path each get about 1,460 ps at WC, give or take the distance of their register from the reference pin in the tree, which is at most 75 ps here. At BC the reference pin sees the clock at 392.9 to 406.7 ps and our registers at 359.0 to 451.4 ps, so an input has about 50 ps of hold margin and an output needs about 20 ps of path, give or take up to about 60 ps in the same way.

The sign-off hook takes the name of the reference pin from the layout constraints and gives the early and late arrival of the clock there at each corner. For every port, corner and search it reads the latency that the launch of an input or the capture of an output used and the pin that latency was taken at. ``make pnr`` fails unless exactly one pin matches the name and every port that a timed path reaches was timed from that pin at the arrival that its search requires. The ports that no timed path reaches are counted. ``make pnr-signoff`` runs the final report and the hook again on a finished layout, so that a change of the hook can be checked without a new layout.

Clock tree
~~~~~~~~~~

In the layout of the results below the tree reaches its pins at 631.0 to 721.7 ps at WC and at 359.0 to 451.4 ps at BC on extracted wires, rising edges from the earliest to the latest register or macro pin. Clock tree synthesis built it with 3,244 buffers and reported 681.2 to 697.1 ps, a skew of 15.9 ps and a largest slew at a register of 42.7 ps. After extraction the skew is 90.7 ps at WC and 92.3 ps at BC. The widest pair in the setup skew of the final report lies in brd_mem, from ``issue_bank_app_s4`` to ``issue_part_app_s5`` of the same bit, 75.2 ps apart. We have not traced that growth further.

The layout before it, on commit 2ad8a41 with the same RTL, floorplan and settings, had a tree of 5,062 buffers in 11 to 14 levels, and most leaves drove 14 to 18 pins. The table gives its insertion delay and skew at each step. The first line is the report of clock tree synthesis. The other lines after it are timed at WC on the saved design of the step, with the wires estimated as that step estimated them, and the last line is the final report on extracted wires.

=========================================  ==================  ==================  ============
step and wires                             WC                  BC                  make target
=========================================  ==================  ==================  ============
clock tree synthesis, its own report       573 to 593 ps, 20   not printed         ``make pnr``
after the hold repair of that step         547 to 589 ps, 42   not timed           ``make pnr``
after global routing and its repairs       563 to 604 ps, 41   not timed           ``make pnr``
final report, extracted                    545 to 602 ps, 57   322 to 379 ps, 57   ``make pnr``
=========================================  ==================  ==================  ============

The last figure of each cell is the skew in ps. The median pin sat at 566 ps after clock tree synthesis and at 576 ps on global routes.

The tree of the release layout, built with the same floorplan and settings but with the platform's wire values alone, was balanced to 25 ps by clock tree synthesis and came out at 127 ps after extraction. To find where, we ran ``make pnr`` once more on that setup up to global routing and timed each saved step in the same way:

=========================================  ====================  ========  ============
step and wires                             WC                    median    make target
=========================================  ====================  ========  ============
clock tree synthesis, its own report       642 to 667 ps, 25     not read  ``make pnr``
after the hold repair of that step         642 to 667 ps, 25     648 ps    ``make pnr``
after global routing and its repairs       685 to 836 ps, 151    720 ps    ``make pnr``
final report, extracted (earlier run)      535 to 662 ps, 127    not read  ``make pnr``
=========================================  ====================  ========  ============

The three models disagree because the router estimates wires from the values of the platform's ``setRC.tcl`` unless extraction rules have been read, and the stock flow reads none. Clock tree synthesis prices the wires one way on placement, the steps on global routes another way, and only the final report uses the extraction rules. The long branches with few levels moved most. On global routes about a fifth of the pins (those from 780 to 810 ps) hung on branches of 11 levels with long trunks, such as the registers of ``gen_lane[5].u_retire`` of brd_vnu at the right end of the middle band, whose branch runs out to x = 641 um and back to 558 um. The latest of them came 168 ps after the latest pin of the tree as clock tree synthesis left it. The hold repair on global routes then padded the paths that this estimated skew made short, with 12,535 buffers, and on extracted wires the same tree came out faster and uneven in another way. The widest pair of the setup search, ``pair_min_s4`` and ``minimum_s5`` of ``gen_lane[5].u_retire``, was already the widest pair at BC after clock tree synthesis (41.9 ps), and was 109 ps apart after extraction.

The layout now reads the extraction rules before every step, so that every estimate forecasts the extraction. Clock tree synthesis then built smaller leaf clusters (5,062 buffers against 3,275), and the hold repair on global routes inserted 798 buffers instead of 12,535. In the layout of commit 2ad8a41 the pins moved by at most 29 ps from the report of clock tree synthesis to sign-off, and the skew grew from 20 ps to 57 ps. We have not traced that growth further.

The tree of the automatic macro placement, in the earlier layouts below, had 12 levels and 2,074 buffers:

=====================================  ==================  =================  ============
stage and wires                        WC                  BC                 make target
=====================================  ==================  =================  ============
after clock tree synthesis, estimated  583 to 652 ps, 69   341 to 410 ps, 69  ``make pnr``
after global routing, estimated        590 to 700 ps, 110  356 to 439 ps, 84  ``make pnr``
after detailed routing, extracted      508 to 600 ps, 92   298 to 363 ps, 65  ``make pnr``
=====================================  ==================  =================  ============

The routed figures of that tree come from the first of those attempts, timed on its routed design with extracted wires. The routed tree at BC was about 60 ps faster than the estimate on global routes, which is why the outputs still missed hold after the repair on global routes and why the layout now repairs once more after detailed routing.

Results
~~~~~~~

The layout on commit 3f16e55, the shipped RTL with the placed macros of the floorplan above, is clean. Every net is routed, neither the router nor the check of the final report finds a design-rule violation, and no slack is negative at either corner:

================================================  =====================================================  ====================
figure                                            value                                                  make target
================================================  =====================================================  ====================
signal nets, open                                 530,941, none open                                     ``make pnr``
router DRC violations                             0                                                      ``make pnr``
DRC violations of the final report                0                                                      ``make pnr``
antenna violations, nets and pins                 0 and 0                                                ``make pnr``
ports without a min or max delay                  0 of 368                                               ``make pnr``
worst setup slack, WC                             +714.8 ps                                              ``make pnr``
worst hold slack, WC                              +50.8 ps                                               ``make pnr``
worst recovery and removal slack, WC              +978.8 ps and +155.8 ps                                ``make pnr``
worst setup slack, BC                             +1,101.8 ps                                            ``make pnr``
worst hold slack, BC                              +18.6 ps                                               ``make pnr``
worst recovery and removal slack, BC              +1,225.6 ps and +93.0 ps                               ``make pnr``
reference pin arrival, WC                         646.7 to 668.3 ps                                      ``make pnr``
reference pin arrival, BC                         392.9 to 406.7 ps                                      ``make pnr``
port latency, WC, max and min search              inputs 668.3 and 646.7 ps, outputs 646.7 and 668.3 ps  ``make pnr-signoff``
port latency, BC, max and min search              inputs 406.7 and 392.9 ps, outputs 392.9 and 406.7 ps  ``make pnr-signoff``
ports from another pin, and ports without a path  0, and 7 of 368, at both corners                       ``make pnr-signoff``
clock tree at WC, extracted                       631.0 to 721.7 ps, skew 90.7 ps                        ``make pnr``
clock tree at BC, extracted                       359.0 to 451.4 ps, skew 92.3 ps                        ``make pnr``
hold buffers inserted                             2,292                                                  ``make pnr``
cell area and utilization                         212,742 um2, 41%                                       ``make pnr``
run time of the layout stages                     1,393 s                                                ``make pnr``
peak memory of a layout stage                     8.5 GB (detailed routing)                              ``make pnr``
================================================  =====================================================  ====================

The slacks are those of the final report, on wires extracted with the platform's rules. The worst setup endpoint at WC is ``minimum_s6`` of ``gen_lane[2].u_issue`` in brd_vnu, and at BC a bit of ``retry_limit`` in brd_out_regs. The worst hold endpoint at BC is write-data pin ``wd_in[73]`` of an APP sub-bank (bank 5, sub-bank 0), and at WC ``difference_s6`` of ``gen_lane[0].u_issue`` in brd_vnu, followed by the register of ``apb_pslverr`` (+51.3 ps). The worst removal at both corners is at ``bank_write_s5`` of brd_out_staging. Hold buffers were inserted in three stages: 1,250 after clock tree synthesis, 583 on the global routes and 459 in the stage of detailed routing. The repair after detailed routing found +714.9 ps of setup and +17.3 ps of hold on the routed design, with 30 pins at or over their limits, and kept its first round, which left +18.6 ps of hold and no pin over a limit. ``make pnr-signoff`` later ran the final report again on the same layout, with the hook that checks every port, and gave the same slacks, arrivals and latencies.

The figures come from ``make pnr`` with ``JOBS=4`` on commit 3f16e55, whose decoder RTL is the RTL as it ships, with the setting of ``syn/pnr/config.mk`` that has every step estimate wires from the extraction rules, on a shared 8-core machine where other jobs ran at the same time. The layout step took 1,505 s of wall time, and the peak memory is that of the flow's stage log. The two layouts before it were clean as well. The release layout, with the platform's wire values, had setup +232.9 ps at WC, hold +22.0 ps at BC, 16,125 hold buffers and 1,687 s of layout stages on eight threads. The layout of commit 2ad8a41, with the wire estimates of this one, had setup +602.9 ps at WC, hold +19.1 ps at BC, 4,032 hold buffers and 4,018 s of layout stages on four threads. The routed netlists of all three were proved equivalent to the RTL (``make equiv-routed``, see Equivalence and gate-level runs).

Earlier attempts
~~~~~~~~~~~~~~~~

Two attempts with the automatic macro placement, before the write registers of brd_in were split, were not clean:

=================================  =========================  =========================  ============
figure                             first attempt              second attempt             make target
=================================  =========================  =========================  ============
router DRC violations              1 short                    1 short                    ``make pnr``
antenna violations, nets and pins  0 and 0                    0 and 0                    ``make pnr``
hold buffers inserted              10,982                     about 11,350               ``make pnr``
worst setup slack, extracted       +470.5 ps                  +468.1 ps                  ``make pnr``
worst hold slack, extracted        -32.6 ps at BC on outputs  +11.1 ps                   ``make pnr``
final report                       refused by the extraction  refused by the extraction  ``make pnr``
run time of the layout stages      1,843 s                    2,840 s                    ``make pnr``
peak memory of a layout stage      6.8 GB                     7.9 GB                     ``make pnr``
=================================  =========================  =========================  ============

Both runs ended with the same short on M6, between the nets of write-data bits 50 and 51 of the channel-buffer macros. Each of these nets fanned out from one inverter to nine macros of brd_in, whose pins sat next to each other in the 4 um channels of the macro array. Detailed routing left it after 18 rounds, the router's own mending of markers could not remove it, and the reroutes of the repair after detailed routing left it too. The extraction of the final report then refused the layout, so neither run has a final report, and the slacks above are those that the router's repair printed on its own extraction of the routed design (the first attempt's figures come from a timing run of its routed design outside the flow). Every other figure of sign-off was met in the second attempt.

The first attempt with placed macros used 30 um channels and gaps of 27 um between pairs, with rows in both, and the macros of a column touched. The channel buffers routed without trouble there, but global routing overflowed M6 at the pin edges of the extrinsic and the right-hand row-state pair (0.5% of the die above capacity, 116% at the worst spot). Most of the nets there were write data of the row-state lanes, whose drivers sat 150 to 250 um away in the middle of the die, and M6 is the only layer on which a wire crosses a macro sideways. Detailed routing fell from 63,290 violations after its first round to 109 after its seventh and then rose again, to between 130 and 321. We stopped it after 49 rounds (about 32 minutes, at a peak of 10.2 GB) with 256 violations. Two kinds were left: M6 shorts in the channel of the extrinsic pair, and M4 spacing faults at ``rd_out[0]`` of every macro that sat on another, whose wire ran beside the end of a supply stripe on M4. That run inserted 3,857 hold buffers after clock tree synthesis and 9,610 on the global routes, and met setup by 341.3 ps on the global routes. The floorplan above follows from it: the pairs stand back to back, so the channels are 51.4 um wide and hold all the rows beside the macros, and stacked macros are 2.16 um apart. Global routing of the clean run was over capacity on 0.1% of the die, with 109% at the worst spot, at a pin edge of the extrinsic pair.

The first layouts, on the RTL before the counters were split, routed cleanly but missed setup at WC by 45.7 ps on ``apb_pslverr``, with a hold slack of +8.0 ps at BC.

Equivalence and gate-level runs
-------------------------------

Each netlist is proved equal to the RTL by the equivalence checker, and the netlist of Z = 32, P = 8 also runs in the simulator. The checker reads the netlist flat, with every fakeram macro a black box that is compared at its pins, so the macros' contents and timing are outside the proof. It runs two jobs on each netlist:

* against an independent reading of the RTL, in which registers may be merged or moved, every power-up state of the netlist must act like one of the RTL (``mode: replace``). That reference cannot name the registers of the reset synchronizer, so glitches on clocks and clears are not looked for in this job.
* against the word-level view that synthesis writes, every register is paired with its RTL register by name and compared from the first cycle (``mode: strict``), and clocks and clears must come straight from ``clk`` and the synchronizer. This view takes the register record of synthesis on trust, which is why the first job is run as well.

An x of the RTL is free in both jobs, so the netlist must agree whatever value it stands for. A job that runs out of time or memory gives no answer and fails its target.

``make gls`` runs the synthesized netlist of Z = 32, P = 8 with the macro models of ``dv/ram_models`` and the ASAP7 cell models of the stock flow, in four states with zero cell delay and no timing checks. No register is set at time 0, so every one starts unknown. The routed netlist of ``make pnr`` runs in the same way when ``PNR_NETLIST`` names it (``build/pnr/results/asap7/brd_top/base/6_final.v``, with ``GLS_DIR`` set to a folder of its own). Two runs are made:

* the ``mixed`` test of the top-level testbench (seed 15), with every output beat and status compared bit for bit with the C model. The testbench and its cover points probe two ports of ``brd_term`` (``term_sched_start`` and ``term_sched_stop``), which the flat netlist does not have. The gate-level build binds a stand-in named ``u_term`` into ``brd_top`` that holds both low (``dv/gls/brd_gls_term_probe.sv``), so the testbench runs unchanged, but the tests that wait for these pulses (``reg_decode`` and the performance runs) cannot run on a netlist.
* ``dv/gls/brd_gls_x_tb.sv``, which holds ``rst_n`` low from time 0 with every input known, writes LIMIT in the first cycle out of reset and then streams one sector of random symbols through the block, with its output taken at once. In every cycle from the first after the synchronizer releases until the end of the run it checks that ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``m_axis_tuser``, ``apb_pready`` and ``apb_pslverr`` are known. In reset it checks that ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low. The data registers have no reset, so ``m_axis_tdata`` is unknown in the first cycle out of reset, and the run fails if it is not, because it would then not have started from unknown values.

The runs below were made on a shared 8-core machine with at most four threads each, all of them on the RTL as it ships. The rows of the shipped size were run on commit 2c87a7f, the commit of the release layout, in its clone right after its ``make pnr``. The rows of Z = 32, P = 8 were run on commit 3f16e55 right after the ``make pnr`` of the results above, on the netlist that it synthesized and on its routed netlist.

=======================================  ============================  ==============================  ===============  =====================
run                                      netlist                       result                          run time         make target
=======================================  ============================  ==============================  ===============  =====================
synthesis of the shipped size            Z = 304, P = 16               1,078,413 cells                 388 s of CPU     ``make equiv``
equivalence against the RTL reading      Z = 304, P = 16, synthesized  equivalent, 267 macros at pins  696 s, 9.8 GB    ``make equiv``
equivalence against the word-level view  Z = 304, P = 16, synthesized  equivalent, 267 macros at pins  598 s, 9.5 GB    ``make equiv``
synthesis of Z = 32, P = 8               Z = 32, P = 8                 440,508 cells                   not recorded     ``make pnr``
equivalence against the RTL reading      Z = 32, P = 8, routed         equivalent, 95 macros at pins   192 s, 9.3 GB    ``make equiv-routed``
equivalence against the word-level view  Z = 32, P = 8, routed         equivalent, 95 macros at pins   225 s, 8.9 GB    ``make equiv-routed``
top-level test ``mixed``, seed 15        Z = 32, P = 8, synthesized    passed, 12 sectors bit-exact    19 s             ``make gls``
control outputs from unknown values      Z = 32, P = 8, synthesized    passed, 1,550 cycles known      21 s             ``make gls``
top-level test ``mixed``, seed 15        Z = 32, P = 8, routed         passed, 12 sectors bit-exact    17 s             ``make gls``
control outputs from unknown values      Z = 32, P = 8, routed         passed, 1,550 cycles known      16 s             ``make gls``
=======================================  ============================  ==============================  ===============  =====================

The memory is the checker's peak. The shipped size was checked whole, not unit by unit, and ``make equiv`` took 28 minutes from synthesis to the last verdict, on commit 2c87a7f of main, the commit of the release layout. On both netlists of Z = 32, P = 8 the ``mixed`` run decoded 12 sectors in 28 iterations over 15,568 cycles. In the runs from unknown values every one of the 64 bits of ``m_axis_tdata`` was unknown in the first cycle out of reset, and each of the six control outputs was known in every one of the 1,550 cycles that followed. The same runs on the synthesized netlist of the release layout gave the same counts.

The routed netlists of the two layouts before it were proved equivalent in both jobs as well: that of the release layout in 224 s (8.7 GB) and 325 s (9.0 GB), and that of commit 2ad8a41, copied into a clean checkout of commit 9c85663 with the same decoder RTL, in 742 s (8.7 GB) and 1,729 s (9.1 GB).

While the flow was brought up, the synthesized netlist of Z = 32, P = 8 of the earlier RTL was also proved equal to it in both jobs (about ten minutes each), and ``make gls`` passed on that netlist as well.

What was run
------------

The figures above come from seven ``make synth`` runs and five ``make pnr`` runs. The first synthesis and the first two layouts, the first without the hold margin, ran on the RTL before the repairs. The second synthesis ran on the repaired RTL with the counter sum described above, a third (not tabled) on the counter select, which missed by 388 ps, and a fourth on the counters one cycle behind the output. The fifth ran on the counters split into halves and the sixth on the RTL as it ships. A seventh run on the text as committed, in which only some declarations had moved, gave the same cells, registers, area, slacks and endpoints. The third layout ran on the RTL before the counters were split, and the fourth and fifth on the RTL as it ships. The fourth was stopped at clock tree synthesis and the fifth during detailed routing. The figures of the first layouts are those of the third run. Later one run stopped after clock tree synthesis to look at the tree, and two ran the whole flow, the attempts with the automatic macro placement. The routed design of the first attempt was also timed outside the flow with extracted wires, once as it was and once after a trial of the repair that the second attempt then ran inside the flow. The equivalence checks and gate-level runs are given in the section before this one.

The layouts with placed macros came after these. The first floorplan was run through global placement on the netlist of the RTL before the write registers of brd_in were split, to check the macro positions, rows, taps and supply nets and to see where the cells went. Two ``make pnr`` runs followed in clean clones, both on RTL with the split write registers: the first attempt of the section on earlier attempts, stopped in detailed routing, and the release layout, whose floorplan had first been run through its floorplan stages on the netlist of that first attempt. The RTL of the release also holds a later change to ``brd_vnu_coef``. ``make gls`` and ``make equiv-routed`` ran in the clone of the release layout. With every step estimating wires from the extraction rules, ``make pnr`` ran once to the end on commit 2ad8a41, and the release setup ran once more up to global routing to trace its tree (see Clock tree). On commit 3f16e55, with the ports timed from the reference pin, ``make pnr`` ran once, and after it ``make pnr-report``, ``make equiv-routed`` and ``make gls`` on the synthesized and on the routed netlist, all in one build folder. Each passed at its first run. ``make pnr-signoff`` then ran the final report again on that layout with the sign-off hook of commit dceafd3, which checks every port.

Detector
--------

The detector (brd_det_top) is synthesized at its shipped parameters (SAMPLE_W = 8, W = 192, A = 32, E = 8, N_BITS = 36,480) in the same way as the decoder: 480 MHz, the ASAP7 RVT cells at the slow corner, the fakeram Liberty files for the macros, and registers that keep their source names and polarity. ``make det-synth`` writes the netlist and its log to ``build/det/syn``, and ``make det-synth-report`` prints the figures from them. A build with two engines is laid out through the stock flow, and its routed netlist is checked for equivalence and run in the simulator. The synthesized netlist of the shipped build is proved equal to its RTL.

Constraints
~~~~~~~~~~~

``syn/brd_det_top.sdc`` is written on the pattern of ``syn/brd_top.sdc`` and uses the budgets of the constraints table above: a 2,083 ps clock, 625 ps of maximum delay and 50 ps (inputs) or -20 ps (outputs) of minimum delay on every data port, a ``BUFx2_ASAP7_75t_R`` driving each timed input and 2 fF on each output. ``rst_n`` is left untimed for the same reason as in the decoder, because it feeds only the two flops of ``brd_rst_sync``. There are no false paths and no multicycle paths.

=========  ==========================================================================================
direction  timed ports
=========  ==========================================================================================
input      ``s_axis_tvalid``, ``s_axis_tdata``, ``s_axis_tlast``, ``s_axis_tuser``, ``m_axis_tready``,
           ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``, ``apb_pstrb``,
           ``apb_pprot``
output     ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tlast``, ``m_axis_tuser``,
           ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
=========  ==========================================================================================

The layout constraints (``syn/pnr/brd_det_top.sdc``) read this file, time every port from the clock's arrival at the last flop of the reset synchronizer as the decoder's layout does (see Port timing), and add the delays of ``rst_n`` into the two flops of the synchronizer.

Results
~~~~~~~

The RTL as it ships meets 480 MHz before repair with 168.8 ps to spare and no negative slack. The table holds four runs: the first run, on the engine before it reached W + A cycles a window, the run after the two repairs in brd_det_bmu, the run on the engine at W + A cycles a window before the repair of brd_det_soft, and the RTL as it ships. The sample slots were already split in the first run (see below), because synthesis refused the RTL without that change. As for the decoder, the slack is the worst setup slack at the slow corner with ideal clocks and wires estimated by fan-out, before any buffering or sizing, and synthesis also estimates the slack after a layout's repair.

===============================================  ==============  ===============  ===============  ==============  ======================
figure                                           first run       branch metrics   engine at W + A  shipped RTL     make target
===============================================  ==============  ===============  ===============  ==============  ======================
worst setup slack, before repair                 -226.3 ps       +41.8 ps         -478.1 ps        +168.8 ps       ``make det-synth``
total negative slack, before repair              -53,902.5 ps    0                -164,802.8 ps    0               ``make det-synth``
worst setup slack, estimate after layout repair  +9 ps           +12 ps           +2 ps            +11 ps          ``make det-synth``
cells                                            529,872         559,116          566,725          582,554         ``make det-synth``
registers                                        85,213          96,477           96,549           99,069          ``make det-synth``
area                                             122,871 um2     129,431 um2      130,191 um2      132,249 um2     ``make det-synth``
area of the macros                               48,557 um2      48,557 um2       48,557 um2       48,557 um2      ``make det-synth``
fakeram7_64x256                                  32              32               32               32              ``make det-synth-report``
CPU time                                         136 s           129 s            118 s            144 s           ``make det-synth``
peak memory                                      1.6 GB          1.7 GB           1.7 GB           2.1 GB          ``make det-synth``
===============================================  ==============  ===============  ===============  ==============  ======================

Each run took one to two and a half minutes of wall time with four threads, on a shared 8-core machine under a heavy load from other jobs. The peak memory varies from run to run. The RTL as it ships gave the same netlist in two other runs, with peaks of 1.9 and 2.0 GB and 151 s of CPU time each.

Every macro sits in an engine. The alpha stores and the output slots each fit one fakeram7_64x256, and the sample slots are flops.

===============  ================================================  ====================
array            organization                                      macros
===============  ================================================  ====================
alpha store      8 engines x 2 buffers of 48 x 192 bits, 1 each    16 fakeram7_64x256
output slots     8 engines x 2 slots of 24 x 188 bits, 1 each      16 fakeram7_64x256
sample slots     8 engines x 2 slots of 33 x 64 bits, in flops     none
===============  ================================================  ====================

An alpha buffer uses 56% of its macro's bits and an output slot 28%. The macros take 37% of the block's area.

The registers below were counted by instance name in the netlist of ``make det-synth`` for the RTL as it ships. Each engine line is the sum over the eight engines, and the two of brd_rst_sync are left out.

==============================================  =========
unit                                            registers
==============================================  =========
sample slots (brd_det_slots)                    35,024
soft output (brd_det_soft)                      19,784
branch metrics of the backward units            17,096
branch metrics of the forward units             17,096
backward units, without their branch metrics    2,680
forward units, without their branch metrics     2,480
engine control and RAM wrappers                 1,192
brd_det_regs                                    2,455
brd_det_out                                     869
brd_det_in                                      391
==============================================  =========

The sample slots hold 33,792 of their bits as data. Of the 13,856 registers that the repairs and the engine change add to the first run, 8,192 are the registered means of brd_det_bmu, 3,072 the wider half products of brd_det_bmu, 2,520 the partial products of brd_det_soft and 72 come with the engine change.

Paths that missed 480 MHz
~~~~~~~~~~~~~~~~~~~~~~~~~

The first attempt did not get as far as timing. Each engine held its two sample slots as one array of 2 x 33 rows of 64 bits, 4,224 bits in all, and synthesis refuses to build a memory of more than 4,096 bits from flops (the stock flow has the same limit). In brd_det_slots each slot is now an array of its own, read through its own select, and the read registers pick the slot. Reads and writes behave as before.

In the first run the failing endpoints fell into four groups, all in the engines. The names leave out the engine prefix (``gen_engine[n].u_engine``), and the counts are over all eight engines.

==================================================  =======================  ===========  =========
endpoint                                            startpoint               worst slack  endpoints
==================================================  =======================  ===========  =========
``u_bwd.u_bmu.product_s1`` (stage 1, tap products)  ``u_bwd.history_s2``     -226.3 ps    321
``u_soft.product_s6`` (stage 6, gain)               ``u_soft.gain_s5``       -149.1 ps    154
``u_fwd.u_bmu.product_s1``                          ``u_fwd.history_s2``     -136.2 ps    266
``u_fwd.u_bmu.distance_s3`` (stage 3, distance)     ``u_fwd.u_bmu.bank_s2``  -15.9 ps     6
==================================================  =======================  ===========  =========

These counts came from the same synthesis with a longer list of endpoints. In stage 1 of brd_det_bmu every sample bit reaches the eight multipliers of its tap, and every coefficient passes the bank select first. Before buffering, about 1.3 ns of the worst path was spent on that fan-out and select, and the rest on an 8 x 8 product that ended in a ripple carry chain. Each product is now formed in two halves, the coefficient times the low nibble of the sample (unsigned) and times the high nibble (signed), 12 bits each, and stage 2 adds six terms instead of three. The sum is the same, bit for bit.

In stage 3 the bank bit selects all 32 means, 512 bits, in front of the subtractions. Our first attempt formed the limit test beside the differences (the difference less DMAX, in parallel) instead of comparing behind the select, which made the stage worse (-90.5 ps over 241 endpoints), presumably because two more adders then hung on the same select. The second attempt registers the means of the window's bank in stage 2 (``mean_s2``), so stage 3 starts from flops. That costs 512 registers in each of the 16 units. With both changes the run met the clock by 41.8 ps.

The engine change to W + A cycles a window then brought back the gain stage of brd_det_soft, at -478.1 ps over 766 endpoints. Its RTL had not changed, and over the earlier runs the same stage had come out anywhere from -176.0 to +41.8 ps, so we did not take the pass for a margin. ``gain_s5`` fans out to all 15 deviations of 13 bits, and about 1.2 ns of the worst path went before the first adder. Stage 6 now forms four partial products per deviation, each gain nibble times each half of the deviation (11 bits each), and stage 7 adds them together with the rounding term, which used to be its only addition. The latency and the result are unchanged.

The five worst endpoints of the RTL as it ships are two half products of a forward unit's stage 1 and the sums of stage 7 of brd_det_soft:

==============================================================  ===============================================  ==========  ======================
endpoint                                                        startpoint                                       slack       make target
==============================================================  ===============================================  ==========  ======================
``gen_engine[4].u_engine.u_fwd.u_bmu.low_s1[143]``              ``gen_engine[4].u_engine.u_fwd.history_s2[18]``  +168.8 ps   ``make det-synth``
``gen_engine[4].u_engine.u_fwd.u_bmu.low_s1[71]``               ``gen_engine[4].u_engine.u_fwd.history_s2[18]``  +177.8 ps   ``make det-synth``
``gen_engine[4].u_engine.u_soft.sum_s7[108]``                   ``gen_engine[4].u_engine.u_soft.gain_shift_s6``  +194.3 ps   ``make det-synth``
``gen_engine[0].u_engine.u_soft.sum_s7[108]``                   ``gen_engine[0].u_engine.u_soft.gain_shift_s6``  +194.3 ps   ``make det-synth``
``gen_engine[1].u_engine.u_soft.sum_s7[108]``                   ``gen_engine[1].u_engine.u_soft.gain_shift_s6``  +194.3 ps   ``make det-synth``
==============================================================  ===============================================  ==========  ======================

Synthesis names the gain stage of brd_det_soft (``gain_s5`` to ``part_s6``) as the worst path after its estimate of a layout's repair, with 11 ps to spare. That margin is thin, and the shipped size has not been laid out. At E = 2 synthesis gave a similar estimate (6 ps), and the routed layout has 686.1 ps to spare at WC (see below).

Layout at E = 2
~~~~~~~~~~~~~~~

At the shipped size the detector has 582,554 cells, so it is laid out at a reduced size, as the requirements allow past 40,000 cells. The layout build has two engines (E = 2) and keeps SAMPLE_W, W, A and N_BITS at their shipped values, so every unit, the window, the acquisition and the sector length are those that ship. Only the number of engines is smaller. ``make det-pnr`` reads the five parameters from the testbench package of that configuration (``dv/det/cfg/brd_det_tb_cfg_s8_w192_e2_pkg.sv``), which the gate-level runs also use, synthesizes ``brd_det_top`` with them under ``syn/brd_det_top.sdc`` and hands the netlist to the stock flow with ``syn/pnr/det_config.mk`` and ``syn/pnr/brd_det_top.sdc``. It works in ``build/det_pnr``, apart from the decoder's layout, and the routed netlist is ``build/det_pnr/results/asap7/brd_det_top/base/6_final.v``. ``make det-synth-pnr`` runs the synthesis alone, and ``make det-pnr-report`` reads the figures of the last layout again.

=============================================  ==============  ======================
figure                                         E = 2           make target
=============================================  ==============  ======================
worst setup slack, before repair               +210.8 ps       ``make det-synth-pnr``
worst setup slack, estimate after layout       +6 ps           ``make det-synth-pnr``
cells                                          154,490         ``make det-synth-pnr``
registers                                      27,347          ``make det-synth-pnr``
area                                           34,496 um2      ``make det-synth-pnr``
area of the macros                             12,139 um2      ``make det-synth-pnr``
fakeram7_64x256                                8               ``make det-synth-pnr``
CPU time                                       41 s            ``make det-synth-pnr``
peak memory                                    0.75 GB         ``make det-synth-pnr``
=============================================  ==============  ======================

The eight macros are the two alpha buffers and the two output slots of each engine, and the sample slots are flops, as at the shipped size. The flow settings follow the decoder's layout where they apply: both corners at every stage, a halo of 2 um around the macros, hold repair aiming 20 ps past zero after clock tree synthesis and on the global routes, the repair on extracted wires after detailed routing, and the sign-off figures of ``syn/pnr/signoff_report.tcl``. The macros take 35% of the area, so the core is sized for 40% utilization and the cells are placed at a density of 0.60. That gives a die of 297.0 um square.

The layout on commit 3f16e55 is clean. Its synthesis gave the cells, registers, area and slacks of the table above, and every net is routed, with no design-rule violation and no negative slack at either corner:

================================================  =====================================================  ========================
figure                                            3f16e55                                                make target
================================================  =====================================================  ========================
signal nets, open                                 185,435, none open                                     ``make det-pnr``
router DRC violations, final check                0 and 0                                                ``make det-pnr``
antenna violations, nets and pins                 0 and 0                                                ``make det-pnr``
ports without a min or max delay                  0 of 383                                               ``make det-pnr``
worst setup slack, WC                             +686.1 ps (``u_soft.least_s4`` of engine 1)            ``make det-pnr``
worst hold slack, WC                              +54.0 ps                                               ``make det-pnr``
worst recovery and removal slack, WC              +1,063.5 ps and +132.6 ps                              ``make det-pnr``
worst setup slack, BC                             +1,097.9 ps                                            ``make det-pnr``
worst hold slack, BC                              +14.3 ps (``wd_in[35]`` of an output-slot macro)       ``make det-pnr``
worst recovery and removal slack, BC              +1,387.8 ps and +84.4 ps                               ``make det-pnr``
reference pin arrival, WC                         251.8 to 273.1 ps                                      ``make det-pnr``
reference pin arrival, BC                         146.2 to 158.7 ps                                      ``make det-pnr``
port latency, WC, max and min search              inputs 273.1 and 251.8 ps, outputs 251.8 and 273.1 ps  ``make det-pnr-signoff``
port latency, BC, max and min search              inputs 158.7 and 146.2 ps, outputs 146.2 and 158.7 ps  ``make det-pnr-signoff``
ports from another pin, and ports without a path  0, and 4 of 383, at both corners                       ``make det-pnr-signoff``
clock tree at WC, extracted                       240.7 to 278.1 ps, skew 37.4 ps                        ``make det-pnr``
clock tree at BC, extracted                       140.5 to 171.0 ps, skew 30.4 ps                        ``make det-pnr``
cell area and utilization                         36,093 um2, 42%                                        ``make det-pnr``
hold buffers inserted                             1,195                                                  ``make det-pnr``
run time of the layout stages                     550 s                                                  ``make det-pnr``
peak memory of a layout stage                     2.6 GB (detailed routing)                              ``make det-pnr``
================================================  =====================================================  ========================

The slacks are those of the final report, on extracted wires. The hold buffers were inserted at two points: 920 after clock tree synthesis and 275 on the global routes. The layout step of ``make det-pnr`` took 631 s of wall time with two threads, on a shared 8-core machine. ``make det-pnr-signoff`` later ran the final report again on the same layout, with the hook that checks every port, and gave the same slacks, arrivals and latencies.

The worst setup endpoint at WC is in stage 4 of brd_det_soft. Synthesis had estimated 6 ps after a layout's repair, on the path from stage 4 to stage 5 of brd_det_soft (``least_s4`` to ``deviation_s5``), so that estimate is cautious for this block. The tightest hold at BC is at the write-data pins of an output-slot macro, and the tightest removal at both corners is at the first flop of the reset synchronizer.

The first layout of the detector, on the same RTL, was clean as well, with setup +623.1 ps at WC, hold +12.3 ps at BC, 36,140 um2 at 42%, 2,848 hold buffers and 703 s of layout stages in at most 2.7 GB. Its clock tree synthesis built a tree of 8 levels and 713 buffers for 27,355 sinks.

Equivalence checks and netlist runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The detector's netlists are checked in the same two jobs as the decoder's, against the independent reading of the RTL and against the word-level view of synthesis, with every fakeram macro a black box compared at its pins. The RTL is read with the parameters of the netlist. ``make det-equiv`` synthesizes the shipped build as ``make det-synth`` does and proves that netlist. ``make det-equiv-routed`` proves the routed netlist of ``make det-pnr`` against the RTL at E = 2, in ``build/det_pnr/syn`` beside the stages of the synthesis that ``make det-pnr`` ran, so it must run after ``make det-pnr`` on the same RTL.

``make det-gls`` runs the routed netlist of ``make det-pnr`` with the macro models of ``dv/ram_models`` and the ASAP7 cell models, as ``make gls`` runs the decoder's netlist: four states, zero cell delay, no timing checks, and every register unknown at time 0. The tap, fill and decap cells of the routed netlist have empty models. The netlist has no parameters, so the target writes those of the layout configuration into the header of its copy of the netlist, and the testbenches set them as they do on the RTL. Three runs are made:

* ``random`` (seed 1) and ``framing`` (seed 2) of the detector's top-level testbench at E = 2, with every output beat, tuser and tlast compared bit for bit with the C model. ``random`` sends three sectors with new parameters committed in mid-traffic, and ``framing`` sends thirteen sectors that end in every way the specification allows (full, early and missing tlast, one beat, one window).
* ``dv/det/gls/brd_det_gls_x_tb.sv``, which holds ``rst_n`` low from time 0 with every input known, writes GAIN and reads ID in the first cycles out of reset, streams one sector of 77 beats of random samples with the output always ready, and reads SECTOR_COUNT at the end. In every cycle after the synchronizer releases it checks that ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``m_axis_tuser``, ``apb_pready`` and ``apb_pslverr`` are known, and in reset that ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low. Every output beat must hold known symbols and the sector's tag. The symbols of ``m_axis_tdata`` have no reset, and the run fails if they are known in the first cycle out of reset, because it would then not have started from unknown values.

We tried the last bench on a copy of the synthesized netlist at E = 2 in which the flop of ``m_axis_tlast`` at the head of the output queue had lost its reset. It failed as it should, with ``m_axis_tlast`` unknown in 408 cycles.

The runs below were made on a shared 8-core machine with at most four threads each, on the RTL as it ships. The memory is the checker's peak, which the routed runs did not record. The routed rows come from the layout on commit 3f16e55.

=======================================  ==================  =============================  =============  =========================
run                                      netlist             result                         run time       make target
=======================================  ==================  =============================  =============  =========================
synthesis of the shipped build           E = 8               582,554 cells                  84 s           ``make det-equiv``
equivalence against the RTL reading      E = 8, synthesized  equivalent, 32 macros at pins  521 s, 9.4 GB  ``make det-equiv``
equivalence against the word-level view  E = 8, synthesized  equivalent, 32 macros at pins  342 s, 9.8 GB  ``make det-equiv``
equivalence against the RTL reading      E = 2, routed       equivalent, 8 macros at pins   155 s          ``make det-equiv-routed``
equivalence against the word-level view  E = 2, routed       equivalent, 8 macros at pins   307 s          ``make det-equiv-routed``
top-level test ``random``, seed 1        E = 2, routed       passed, 3 sectors bit-exact    20 s           ``make det-gls``
top-level test ``framing``, seed 2       E = 2, routed       passed, 13 sectors bit-exact   33 s           ``make det-gls``
control outputs from unknown values      E = 2, routed       passed, 673 cycles known       6 s            ``make det-gls``
=======================================  ==================  =============================  =============  =========================

The ``random`` run gave 13,680 output beats in 64,277 cycles and the ``framing`` run 24,500 beats in 115,149 cycles. In the run from unknown values all 188 symbol bits of ``m_axis_tdata`` were unknown in the first cycle out of reset, each of the six control outputs was known in every one of the 673 cycles that followed, and all 77 output beats held known symbols. The cover points of the engines' slots read internal signals of brd_det_top (``in_engine_open`` and the engines' slot reads), which the flat netlist does not have, so the gate-level file list defines ``BRD_DET_GATE_LEVEL`` and the testbench leaves those points out. The first layout's routed netlist and, before it, the synthesized netlist at E = 2 passed the same three runs with the same counts (``make det-gls DET_GLS_NETLIST=build/det_pnr/syn/out/net.v``).

What was run on the detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ten synthesis runs were made. The first, on the RTL before the engine change, stopped on the sample-slot array, and every later run has the slots split. Of the nine that finished, four are in the table. Four more gave the same netlist as a run of the table: the first run and the run after the brd_det_bmu repairs were repeated with a longer list of endpoints, and the RTL as it ships was run once more with that list and once after its text was formatted. The last one was the first attempt at stage 3, which gave the -90.5 ps above. The run on the engine at W + A cycles a window was made on a copy of the engine files that is identical to the engine as committed. ``make det-lint`` and ``make det-elab`` passed on the RTL after the brd_det_bmu repairs and on the RTL as it ships. On both, the simulator ran the shipped-configuration lines and the smaller configurations (sample widths 6 and 7 among them) of the detector's top-level test list and every engine line of its unit list. All passed, except four engine lines on the RTL before the engine change, which failed on their throughput target (227.5 cycles a window against 224) with or without these repairs. On the RTL as it ships the chained bench into the decoder passed, and so did the first engine line in the Verilator build of the engine bench. The other Verilator lines were not run.

For the first layout, ``make det-synth-pnr`` ran once before it and ``make det-pnr`` once. That attempt was clean, so no second attempt was made, and ``make det-pnr-report`` read its figures again after the area and the hold buffers were added to it. ``make det-gls`` ran on the synthesized netlist at E = 2 and then on the routed netlist, and ``make det-equiv-routed`` ran once, on the routed netlist. On commit 3f16e55, with the ports timed from the reference pin, ``make det-pnr``, ``make det-pnr-report`` and ``make det-equiv-routed`` ran once each and passed. ``make det-gls`` failed there, because its ``random`` and ``framing`` runs did not build with the slot covers, and passed on the same netlist with the testbench of commit 8d7d24c, which leaves those covers out of netlist runs. ``make det-pnr-signoff`` then ran the final report again on that layout with the sign-off hook of commit dceafd3, which checks every port. The first ``make det-equiv`` was stopped in its first job, when the machine ran short of memory beside the decoder's layout. The second passed its first job and was stopped in the second for the same reason. That job was then run again alone on the same netlist (``make -o det-synth det-equiv EQUIV_JOBS=words``), which gave the verdict in the table. On the RTL, the top-level testbench at E = 2 (``dv/det/cfg/s8_w192_e2.f``) passed ``random`` (seed 1) and ``framing`` (seed 2) in the simulator. That configuration is not in the test list. The shipped size (E = 8) has not been laid out or run as a netlist.

Equalizer
---------

The equalizer (brd_eq_top) is synthesized at its shipped parameters (ADC_W = 7, OUT_W = 8, N_TAPS = 10, INTERP_TAPS = 6, N_BITS = 36,480) in the same way as the decoder and the detector: 480 MHz, the ASAP7 RVT cells at the slow corner, and registers that keep their source names and polarity. It has no macros. Every array of the block is smaller than 4,096 bits or is held in slices of flops, the output queue among them. ``make eq-synth`` writes the netlist and its log to ``build/eq/syn``, and ``make eq-synth-report`` prints the figures from them. The targets of this section are in ``dv/eq/signoff.mk``.

Constraints
~~~~~~~~~~~

``syn/brd_eq_top.sdc`` is the detector's file with the equalizer's name, so its ports get the budgets of the constraints table above: a 2,083 ps clock, 625 ps of maximum delay and 50 ps (inputs) or -20 ps (outputs) of minimum delay on every data port, a ``BUFx2_ASAP7_75t_R`` driving each timed input and 2 fF on each output. ``rst_n`` is left untimed in synthesis because it feeds only ``brd_rst_sync``. There are no false paths and no multicycle paths.

The layout constraints (``syn/pnr/brd_eq_top.sdc``) read this file and time every port from the reference pin, as the decoder's and the detector's layouts do, with ``rst_n`` timed into the synchronizer.

Results at the shipped size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slack is the worst setup slack at the slow corner before any repair. Synthesis also estimates the slack after a layout's repair, which is given below it. The columns are named by commit. 15fe178 is the RTL before the timing repairs of the next section, 7efded6 the RTL with them and with later changes of other units, 9c85663 the RTL after the FIR's coefficient register was simplified (da57441), 2bc20cd the RTL after the sector output took its coefficient set from the FIR beat (4b2c9a5), b62bba3 the RTL after the timing repairs of that commit, and 81cb801 the RTL after one more repair in the LMS.

========================================  ===========  ===========  ===========  ===========  ===========  ===========  =================
figure                                    15fe178      7efded6      9c85663      2bc20cd      b62bba3      81cb801      make target
========================================  ===========  ===========  ===========  ===========  ===========  ===========  =================
worst setup slack, before repair          -149.9 ps    -30.3 ps     +23.8 ps     -31.5 ps     +79.1 ps     +91.5 ps     ``make eq-synth``
total negative slack, before repair       -9,785.2 ps  -43.5 ps     0            -181.0 ps    0            0            ``make eq-synth``
worst setup slack, estimate after layout  +44 ps       +71 ps       +103 ps      +79 ps       +43 ps       +18 ps       ``make eq-synth``
cells                                     198,042      209,125      209,101      208,412      218,559      219,110      ``make eq-synth``
registers                                 41,617       45,112       45,112       44,758       45,748       45,750       ``make eq-synth``
area                                      29,539 um2   31,308 um2   31,308 um2   31,136 um2   32,357 um2   32,408 um2   ``make eq-synth``
CPU time                                  75 s         88 s         80 s         76 s         79 s         64 s         ``make eq-synth``
peak memory                               1.1 GB       1.2 GB       1.2 GB       1.2 GB       1.2 GB       1.2 GB       ``make eq-synth``
========================================  ===========  ===========  ===========  ===========  ===========  ===========  =================

The second column has 3,495 more registers, most of them in stage 3b of the timing detector and its split products. The FIR has fewer than before, because the register of its window (170 bits) and its products take the place of its products and the first level of its tree. The coefficient change left the registers as they were and took out 24 cells. The change of the sector output took out 354 registers, because the read-back set no longer travels through the timing detector and the LMS to the output unit.

Paths that missed 480 MHz
~~~~~~~~~~~~~~~~~~~~~~~~~

At first the block did not synthesize, because the output queue held its 63 entries of 70 bits (4,410 bits) in one array, and synthesis builds no memory of more than 4,096 bits from flops. The queue is now held in slices. Before that change we measured the timing on a copy of the queue with two arrays of half the width, which gave -215.2 ps and a total of -15,962.0 ps. A longer list of endpoints from that run gave these groups:

====================================================  =================================  ===========  =========
endpoint                                              startpoint                         worst slack  endpoints
====================================================  =================================  ===========  =========
``u_core.u_fir.product_s1`` (FIR products)            ``u_interp.interp_fir_valid``      -215.2 ps    9
``u_core.u_fir.product_s1``                           ``u_interp.interp_fir_beat``       -142.6 ps    73
``u_core.u_ted.product_s5`` (error-term products)     ``u_core.u_ted.item_s4``           -153.8 ps    75
``u_core.u_ted.later_difference_s4`` (second bit)     ``u_core.u_ted.partial_s3``        -133.5 ps    53
``u_core.u_ted.partial_s3`` (third bit)               ``u_core.u_ted.hold_square_q``     -94.1 ps     112
``u_core.u_ted.partial_s3``                           ``u_core.u_ted.square_s2``         -92.8 ps     39
``u_nco.loop_step_high_l2`` (integrator step)         ``u_nco.loop_step_l1``             -68.1 ps     2
``u_core.u_lms.acc_q`` (accumulators)                 ``u_core.u_lms.acc_q``             -19.0 ps     18
====================================================  =================================  ===========  =========

In the FIR the coefficient select of brd_eq_lms (the load of a read's first beat, by read slot) sat in front of 80 multipliers, and each coefficient bit fanned out to the multipliers of all eight samples. Stage 1 of brd_eq_fir now only registers the coefficients and the sample window, and stage 2 multiplies. The tree then adds its first two levels in stage 3, as sums of four, and one level in each stage after that, so the latency of the FIR is unchanged.

In the timing detector, stage 3 compared two squares and added the lesser one, and stage 4 compared two such sums for each first bit and subtracted the lesser ones. A first attempt formed both sums beside the compare, but synthesis merged the two adders behind the select again and the stage got worse (-204.7 ps). Stage 2 now compares the magnitudes of the two errors beside the squares (the lesser square has the lesser magnitude), and stage 3 selects from that registered flag. Stage 4 is split in two: the new stage 3b picks the lesser metrics and stage 4 subtracts them. The beats wait one cycle less ahead of stage 1 (MARK_WAIT - 1 wait stages), so stage 4 and every output of the unit keep their cycle. The 90 products of stage 5 are formed in stage 4 as two halves of each sample, the low bits unsigned and the high bits signed, and stage 5 adds the halves. Row 0, the last sample of the beat before, comes from a register of the last sample to enter stage 4 and is cleared after its multiply at a read's first beat, so no select lies in front of it.

In the NCO, L1 now clamps the integral step after its shift, and L2 only adds. The LMS accumulator path did not return after these changes and its RTL was left as it was.

Each of these changes keeps the behaviour bit for bit and cycle for cycle, and the tests below were run on them. On commit 7efded6 the RTL still missed 480 MHz before repair, by 30.3 ps at its worst:

=========================================  =====================================  ==========  ==================
endpoint                                   startpoint                             slack       make target
=========================================  =====================================  ==========  ==================
``u_regs.apb_pslverr``                     ``apb_paddr[6]``                       -30.3 ps    ``make eq-synth``
``u_core.u_ted.carried_q[2]``              ``u_core.u_ted.item_s4[281]``          -13.1 ps    ``make eq-synth``
``u_core.u_ted.low_product_s4[13]``        ``u_core.u_ted.entered_y_q[2]``        +19.5 ps    ``make eq-synth``
``u_core.u_ted.low_product_s4[43]``        ``u_core.u_ted.entered_y_q[2]``        +19.6 ps    ``make eq-synth``
``u_core.u_ted.low_product_s4[88]``        ``u_core.u_ted.entered_y_q[2]``        +19.6 ps    ``make eq-synth``
=========================================  =====================================  ==========  ==================

The worst path runs from the APB address port, which arrives at 30% of the period, through the address decode of brd_eq_regs to its registered PSLVERR. The second is the decision chain of stage 4 of the timing detector, from the read of the beat (bit 281 of ``item_s4``) through the select of that read's mark to the eight 4:1 selects and the carried bits. Neither path was in the first run, and the figures move by tens of picoseconds from one run to the next as synthesis trades time for area. On commit 15fe178 with the same repairs the worst endpoints were all in stage 2 of the FIR, at -30.8 ps (-120.2 ps in all), on paths through the recoding of one coefficient bit to the multipliers of all eight samples. A copy of the coefficients for each sample did not help there, because synthesis merged the copies into one register again, and the copies were taken out of the RTL after commit 7efded6.

With the FIR multiplying from its one coefficient register (commit 9c85663) the block meets 480 MHz before repair with 23.8 ps to spare and no negative slack. The worst endpoints are back in stage 2 of the FIR, and PSLVERR is the fourth:

=========================================  =====================================  ==========  ==================
endpoint                                   startpoint                             slack       make target
=========================================  =====================================  ==========  ==================
``u_core.u_fir.product_s2[458]``           ``u_core.u_fir.coef_q[21]``            +23.8 ps    ``make eq-synth``
``u_core.u_fir.product_s2[1058]``          ``u_core.u_fir.coef_q[21]``            +24.4 ps    ``make eq-synth``
``u_core.u_fir.product_s2[1458]``          ``u_core.u_fir.coef_q[21]``            +34.0 ps    ``make eq-synth``
``u_regs.apb_pslverr``                     ``apb_paddr[6]``                       +35.1 ps    ``make eq-synth``
``u_core.u_fir.product_s2[78]``            ``u_core.u_fir.coef_q[31]``            +36.3 ps    ``make eq-synth``
=========================================  =====================================  ==========  ==================

Each FIR path leaves a coefficient bit that drives 25 loads and runs through the recoding into one multiplier. Synthesis estimates that a layout's repair leaves +103 ps, on a path of the NCO's loop filter (``loop_step_l2`` to ``loop_freq``).

Commit 2bc20cd changes only the read-back path of the sector output and leaves stage 2 of the FIR as it was, but synthesis of it misses 480 MHz before repair by 31.5 ps (-181.0 ps in all), on the same kind of path. The five worst endpoints are ``product_s2`` bits 678, 1478, 278, 1278 and 1078, at -31.5 to -22.8 ps, all from ``u_core.u_fir.coef_q[31]``. Synthesis estimates +79 ps after a layout's repair. So stage 2 of the FIR sits within about 30 ps of the clock, and the sizing of an unrelated change moves it across. The miss before repair stands on that commit, and the path needs a change of the RTL to keep a margin.

Commit b62bba3 gives the FIR radix-4 coefficient digits, registered in stage 1, and repairs paths of the timing loop, the timing detector, the LMS and the registers. It meets 480 MHz before repair with 79.1 ps to spare and no negative slack. The worst endpoints are still ``product_s2`` bits of the FIR (118, 1518 and 518 at +79.1 to +81.7 ps), now from the digit register ``digit_s1[79]``. Synthesis estimates +43 ps after a layout's repair, on the path from ``forced_s4`` to ``bits_s5`` of the timing detector. Commit 81cb801 sets the LMS head checks a cycle ahead and meets 480 MHz before repair with 91.5 ps to spare, again at ``product_s2`` of the FIR, but synthesis estimates only +18 ps after a layout's repair, from ``forced_s4`` to ``carried_q`` of the timing detector. Its synthesized netlist was proved equivalent in both jobs of ``make eq-equiv`` (153 s and 251 s, at most 6.1 GB), and its layout, routed equivalence and netlist runs were made on commit 3f16e55, which has the same RTL (see below).

Layout at the smallest tested configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the shipped size the equalizer has about 209,000 cells, and even the smallest tested configuration (ADC_W = 6, OUT_W = 6, N_TAPS = 6, INTERP_TAPS = 4, N_BITS = 256) has about 162,000 (``make eq-synth-pnr``). It is laid out at that configuration, which is past the 40,000 cells that the flow takes whole. ``make eq-pnr`` reads the five parameters from the testbench package of that configuration (``dv/eq/cfg/brd_eq_tb_cfg_a6_o6_t6_i4_n256_pkg.sv``), synthesizes ``brd_eq_top`` with them and runs the stock flow in ``build/eq_pnr`` with ``syn/pnr/eq_config.mk``, ``syn/pnr/brd_eq_top.sdc`` and the post-route hook of ``make pnr``. ``make eq-synth-pnr`` runs the synthesis alone, and ``make eq-pnr-report`` reads the figures of the last layout again. The routed netlist is ``build/eq_pnr/results/asap7/brd_eq_top/base/6_final.v``.

The block has no macros, so the core is sized for 50% utilization and the cells are placed at a density of 0.62. Both corners are used at every stage, and hold repair aims 20 ps past zero, as in the detector's layout.

Synthesis of that configuration (``make eq-synth-pnr``) on commit 9c85663 gave 162,176 cells, 35,806 registers and 24,436 um2, with +37.1 ps before repair (``low_product_s4`` of the timing detector, from ``item_s3b``) and an estimate of +47 ps after a layout's repair. On commit 2bc20cd it gave 162,168 cells, 35,629 registers and 24,369 um2, with -4.7 ps before repair (-9.5 ps in all, on two LMS accumulator bits, ``acc_q[46]`` and ``acc_q[94]`` from ``acc_q[24]``) and an estimate of +37 ps. On commit b62bba3 it gave 170,790 cells, 36,491 registers and 25,376 um2, with -39.8 ps before repair (-70.9 ps in all, on ``read_bounds`` of the NCO from ``loop_read``) and an estimate of +17 ps. In ``make eq-pnr`` on commit 3f16e55, whose RTL is that of commit 81cb801, it gave 170,504 cells, 36,493 registers and 25,382 um2, with +21.8 ps before repair and an estimate of +45 ps after a layout's repair, on the NCO's path from ``fifo_head`` to ``window_beats``. The layout of that netlist is clean:

================================================  =====================================================  =======================
figure                                            3f16e55                                                make target
================================================  =====================================================  =======================
signal nets, open                                 194,995, none open                                     ``make eq-pnr``
router DRC violations, final check                0 and 0                                                ``make eq-pnr``
antenna violations, nets and pins                 0 and 0                                                ``make eq-pnr``
ports without a min or max delay                  0 of 223                                               ``make eq-pnr``
worst setup slack, WC                             +391.0 ps (``u_nco.loop_period``)                      ``make eq-pnr``
worst hold slack, WC                              +52.7 ps                                               ``make eq-pnr``
worst recovery and removal slack, WC              +1,345.9 ps and +102.5 ps                              ``make eq-pnr``
worst setup slack, BC                             +1,062.2 ps                                            ``make eq-pnr``
worst hold slack, BC                              +22.2 ps (``u_core.u_ted.item_s3b``)                   ``make eq-pnr``
worst recovery and removal slack, BC              +1,400.6 ps and +70.0 ps                               ``make eq-pnr``
reference pin arrival, WC                         269.7 to 292.9 ps                                      ``make eq-pnr``
reference pin arrival, BC                         159.3 to 173.0 ps                                      ``make eq-pnr``
port latency, WC, max and min search              inputs 292.9 and 269.7 ps, outputs 269.7 and 292.9 ps  ``make eq-pnr-signoff``
port latency, BC, max and min search              inputs 173.0 and 159.3 ps, outputs 159.3 and 173.0 ps  ``make eq-pnr-signoff``
ports from another pin, and ports without a path  0, and 3 of 223, at both corners                       ``make eq-pnr-signoff``
clock tree at WC, extracted                       263.7 to 300.9 ps, skew 37.1 ps                        ``make eq-pnr``
clock tree at BC, extracted                       152.4 to 179.6 ps, skew 27.2 ps                        ``make eq-pnr``
cell area and utilization                         26,392 um2, 52%                                        ``make eq-pnr``
hold buffers inserted                             10                                                     ``make eq-pnr``
run time of the layout stages                     501 s                                                  ``make eq-pnr``
peak memory of a layout stage                     2.5 GB (detailed routing)                              ``make eq-pnr``
================================================  =====================================================  =======================

The slacks are those of the final report, on extracted wires. The worst removal at both corners is at the first flop of the reset synchronizer (``rst_n_meta_q``). All 10 hold buffers were inserted on the global routes. The layout step of ``make eq-pnr`` took 578 s of wall time with two threads, on a shared 8-core machine. ``make eq-pnr-signoff`` later ran the final report again on the same layout, with the hook that checks every port, and gave the same slacks, arrivals and latencies.

The layouts of the three netlists before it, on the RTL before the LMS change of commit 81cb801, were clean:

======================================  ========================================  ========================================  ========================================  ================
figure                                  9c85663                                   2bc20cd                                   b62bba3                                   make target
======================================  ========================================  ========================================  ========================================  ================
signal nets, open                       188,792, none open                        189,668, none open                        195,902, none open                        ``make eq-pnr``
router DRC violations, final check      0 and 0                                   0 and 0                                   0 and 0                                   ``make eq-pnr``
antenna violations, nets and pins       0 and 0                                   0 and 0                                   0 and 0                                   ``make eq-pnr``
ports without a min or max delay        0 of 223                                  0 of 223                                  0 of 223                                  ``make eq-pnr``
worst setup slack, WC                   +336.9 ps (``u_regs.apb_pslverr``)        +348.4 ps (``u_nco.loop_freq``)           +416.0 ps (``u_nco.loop_period``)         ``make eq-pnr``
worst hold slack, WC                    +59.3 ps                                  +60.4 ps                                  +60.1 ps                                  ``make eq-pnr``
worst recovery and removal slack, WC    +1,253.6 ps and +134.3 ps                 +1,161.9 ps and +204.0 ps                 +1,260.3 ps and +100.8 ps                 ``make eq-pnr``
worst setup slack, BC                   +739.7 ps                                 +776.7 ps                                 +862.1 ps                                 ``make eq-pnr``
worst hold slack, BC                    +23.2 ps (``u_interp.interp_fir_beat``)   +20.0 ps (``apb_prdata[16]``)             +24.5 ps (``first_difference_s4``)        ``make eq-pnr``
worst recovery and removal slack, BC    +1,175.3 ps and +65.5 ps                  +1,177.0 ps and +136.3 ps                 +1,166.3 ps and +40.2 ps                  ``make eq-pnr``
clock tree at WC, extracted             339.7 to 376.1 ps, skew 36.4 ps           361.9 to 390.2 ps, skew 28.3 ps           357.9 to 390.7 ps, skew 32.8 ps           ``make eq-pnr``
clock tree at BC, extracted             184.0 to 216.8 ps, skew 32.8 ps           197.2 to 221.3 ps, skew 24.1 ps           194.2 to 220.6 ps, skew 26.4 ps           ``make eq-pnr``
cell area and utilization               25,586 um2, 52%                           25,555 um2, 52%                           26,413 um2, 52%                           ``make eq-pnr``
hold buffers inserted                   1,075                                     1,065                                     1,097                                     ``make eq-pnr``
run time of the layout stages           2,194 s                                   1,859 s                                   883 s                                     ``make eq-pnr``
peak memory of a layout stage           2.4 GB (detailed routing)                 2.4 GB (detailed routing)                 2.5 GB (detailed routing)                 ``make eq-pnr``
======================================  ========================================  ========================================  ========================================  ================

On commit 9c85663 the hold buffers were inserted at four points: 9 in the floorplan's repair, 969 after clock tree synthesis, 63 on the global routes and 34 in the repair after detailed routing (10, 957, 85 and 13 on commit 2bc20cd, and 9, 966, 81 and 41 on commit b62bba3). The layout step of ``make eq-pnr`` took 2,447 s, 2,170 s and 1,023 s of wall time with three threads, on a shared 8-core machine whose load average was mostly between 33 and 56, so the run times say little about the block.

The layout of commit 7efded6, before the coefficient change, was clean as well, with setup +359.6 ps at WC, hold +25.0 ps at BC, 25,589 um2 at 52%, 1,070 hold buffers and 933 s of layout stages in at most 2.5 GB. An attempt before that, on an earlier state of the RTL with only the first FIR change and with changes of other units in progress, was also clean (+121.8 ps of setup at WC, +25.4 ps of hold at BC, 1,150 hold buffers). Its netlist predates the reset values that the testbench now expects, so its ``random`` run gave a sync miss for every read and failed, while its run from unknown values passed.

Equivalence checks and netlist runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equalizer's netlists are checked in the two jobs of the decoder's, against the independent reading of the RTL and against the word-level view of synthesis. ``make eq-equiv`` synthesizes the shipped build as ``make eq-synth`` does and proves that netlist. ``make eq-equiv-routed`` proves the routed netlist of ``make eq-pnr`` against the RTL at the layout's parameters, in ``build/eq_pnr/syn``, so it must run after ``make eq-pnr`` on the same RTL.

``make eq-gls`` runs the routed netlist with the ASAP7 cell models in four states, with zero cell delay and no timing checks, after writing the layout's parameters into the header of a copy of the netlist. It makes two runs:

* ``random`` (seed 21) of the equalizer's top-level testbench at the layout's configuration, with every output beat, tlast and tuser compared bit for bit with the C model.
* ``dv/eq/gls/brd_eq_gls_x_tb.sv``, which holds ``rst_n`` low from time 0 with every input known, writes LMS and reads ID in the first cycles out of reset, and streams one read of 20 beats of random samples with the output always ready. The read ends before its sync window, so it gives one sector of one beat and a SYNC_MISS_COUNT of 1, which the bench reads back with LMS. In every cycle after the synchronizer releases it checks that ``s_axis_tready``, ``m_axis_tvalid``, ``apb_pready`` and ``apb_pslverr`` are known, and in reset that ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low. ``m_axis_tlast`` and ``m_axis_tuser`` come from the head of the output queue, which has no reset, so they are checked with ``m_axis_tvalid`` high, like the samples. The samples of ``m_axis_tdata`` must be unknown in the first cycle out of reset, or the run did not start from unknown values.

The runs below were made on commits 9c85663, 2bc20cd and b62bba3, each in a clean checkout of its commit, and on commit 3f16e55 in a build folder of its own, on a shared 8-core machine with at most three threads each (four for the checker on commit 3f16e55). Every run that was made passed. The memory is the checker's peak, which the runs on commit 3f16e55 did not record. On that commit only the routed netlist was checked and run. Its RTL is that of commit 81cb801, whose shipped build ``make eq-equiv`` proved equivalent (see above).

=======================================  ==============================  ==========================  ===============  ===============  ===============  ===============  ========================
run                                      netlist                         result                      9c85663          2bc20cd          b62bba3          3f16e55          make target
=======================================  ==============================  ==========================  ===============  ===============  ===============  ===============  ========================
synthesis of the shipped build           shipped                         cells, CPU time             209,101, 80 s    208,412, 76 s    218,559, 79 s    not run          ``make eq-equiv``
equivalence against the RTL reading      shipped, synthesized            equivalent                  449 s, 5.4 GB    258 s, 5.1 GB    194 s, 5.1 GB    not run          ``make eq-equiv``
equivalence against the word-level view  shipped, synthesized            equivalent                  1,060 s, 5.8 GB  315 s, 6.0 GB    485 s, 6.1 GB    not run          ``make eq-equiv``
equivalence against the RTL reading      smallest configuration, routed  equivalent                  611 s, 4.2 GB    175 s, 4.2 GB    158 s, 4.4 GB    112 s            ``make eq-equiv-routed``
equivalence against the word-level view  smallest configuration, routed  equivalent                  1,268 s, 5.0 GB  319 s, 4.8 GB    301 s, 5.2 GB    230 s            ``make eq-equiv-routed``
top-level test ``random``, seed 21       smallest configuration, routed  passed, 12 reads bit-exact  27 s             11 s             31 s             16 s             ``make eq-gls``
control outputs from unknown values      smallest configuration, routed  passed, 75 cycles known     14 s             7 s              16 s             13 s             ``make eq-gls``
=======================================  ==============================  ==========================  ===============  ===============  ===============  ===============  ========================

The ``random`` run gave 353 output beats for 3,423 input beats, in 4,484 cycles on commit 9c85663 and in 4,481 on commits 2bc20cd, b62bba3 and 3f16e55, whose sector output no longer waits for the read-back set. In the run from unknown values all 48 sample bits of ``m_axis_tdata`` were unknown in the first cycle out of reset, the four control outputs were known in each of the 75 cycles that followed, and the one output beat held known samples and the read's tag. The same runs on commit 7efded6 and its layout gave the same verdicts and counts, with the checker's jobs taking 89 to 432 s each. The jobs on commit 9c85663 took up to three times as long, on a machine whose load average was mostly between 33 and 56 through them, and those on commits 2bc20cd and b62bba3 ran at a load between 15 and 35. The netlist of the smallest configuration has not been run before the layout, and the shipped size has not been laid out or run as a netlist.

What was run on the equalizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fifteen synthesis runs of the shipped build were made. Two stopped on the output queue, on the RTL as we found it and once more before the queue change was committed, and one was stopped by us. Six ran on a copy of the queue split in two: the first run gave the groups above (-215.2 ps), its repeat with a longer list of endpoints gave the same, and the repairs in turn gave -204.7, -108.0, -161.2 and -81.5 ps. Three ran on the shared tree with the committed queue and changes of other units in progress, at -87.4, -71.2 and -145.2 ps. The last three are in the tables: commit 15fe178 before and after the repairs, and commit 7efded6, which ``make eq-equiv`` synthesized. Two variants of the NCO change were tried and dropped on the way (both sums formed beside the clamp test in L2, and the clamp test alone moved to L1), and so was a version of the brd_eq_lms accumulator clamp that tested the top two bits of each difference, since the accumulator paths met the clock in the later runs without it. ``make eq-lint`` passed after each change of the RTL.

The repairs were tested on a copy of commit 15fe178 with them and without them, so that changes of other units in progress could not mix in. With them, every line of the unit list for brd_eq_core passed (nine lines at five configurations). The six brd_eq_nco lines printed their own pass line and no error, but make counts them as failed because that bench did not yet print ``TEST PASSED``. Of the random lines of the top-level list, those at the shipped configuration (seed 1) and at seeds 51 and 61 passed. Seeds 21, 31 and 41 failed on an error of the output checkers in reset or on a protocol error, and they failed in the same cycle with the same counts on commit 15fe178 without the repairs, so those failures are not ours. On commit 7efded6 the random lines at seeds 1 and 21 passed. The core bench at seed 1 failed there on the reset coefficients, because the bench already expected the reset set that the LMS took only in the next commit. An earlier version of the NCO change computed the clamp with a conditional expression whose unsized zero made the shift unsigned, and the top-level test caught it with output mismatches in the first sector.

For the layout, ``make eq-synth-pnr`` ran once alone and once in each run of ``make eq-pnr``. Before the runs on commits 9c85663 and 2bc20cd, ``make eq-pnr`` ran to the end twice, on commit 7efded6 and the attempt before it, and was stopped twice in placement, once on a copy with the NCO error just named and once on a copy of a commit that was no longer the head of the branch. ``make eq-gls`` ran on the routed netlist of each of those, and ``make eq-equiv`` and ``make eq-equiv-routed`` ran once each, on commit 7efded6 and its layout. On commit 9c85663, after the coefficient change, ``make eq-equiv``, ``make eq-pnr``, ``make eq-equiv-routed`` and ``make eq-gls`` ran once each, and the same four ran once each again on commit 2bc20cd, after the change of the sector output, and on commit b62bba3, after its timing repairs. On commit 81cb801 only ``make eq-equiv`` ran, which passed. Each of those layout checks passed at its first run, and no setting or constraint was changed for them. On commit 3f16e55, with the ports timed from the reference pin, ``make eq-pnr``, ``make eq-pnr-report``, ``make eq-equiv-routed`` and ``make eq-gls`` ran once each, and each passed at its first run. ``make eq-pnr-signoff`` then ran the final report again on that layout with the sign-off hook of commit dceafd3, which checks every port. The miss of synthesis on commit 2bc20cd lies in the RTL, which commit b62bba3 changed. Before the netlist runs, ``dv/eq/gls/brd_eq_gls_x_tb.sv`` was run on the RTL of the smallest configuration in the simulator and passed. Its first version also checked ``m_axis_tlast`` and ``m_axis_tuser`` in every cycle, and failed on the RTL because the queue head that drives them has no reset. The bench now checks them with ``m_axis_tvalid`` high only.
