Units and their contracts
=========================

The decoder is seven units around one fixed-latency datapath. brd_sched is the only unit that decides when work enters the datapath. Everything downstream of it (brd_mem, brd_vnu, brd_cnu and back to brd_mem) is a pipeline with valid bits that never stalls, so every unit can predict when a command's data reaches it. brd_term, brd_in and brd_out sit beside the datapath and talk through pulses and valid/ready pairs.

All types and constants below are in ``rtl/brd_pkg.sv``. Lane k of P always owns row P*g + k of the current group. Per-lane buses are packed arrays indexed by lane.

Datapath timing
---------------

Take a command for (layer i, group g, column j) that is on the brd_sched outputs in cycle t. Every later event of that edge has a fixed offset from t, given by package constants. The numbers are the default values.

================================  ==================================  =========
event                             cycle                               default
================================  ==================================  =========
command on ``sched_cmd``          t                                   t
APP, channel and C2V RAM read     t + LAT_CMD_TO_RAM                  t + 1
channel data back from brd_in     t + LAT_CMD_TO_RAM + 1              t + 2
row state on ``mem_cnu_state``    t + LAT_CMD_TO_RAM + 1              t + 2
APP words and old C2V at brd_vnu  t + LAT_ISSUE_DATA                  t + 6
V2C list at brd_cnu               t + LAT_V2C                         t + 17
================================  ==================================  =========

When the last column of a group is on ``sched_cmd`` in cycle T, the group's output phase follows at fixed offsets from T, one column a cycle in the order 0 to NB_COLS - 1, with no gap:

===================================  ======================================  ==============
event for output column j            cycle                                   default
===================================  ======================================  ==============
new C2V at brd_vnu                   T + LAT_LAST_TO_NEW + j                 T + 22 + j
new APP words at brd_mem, hd stream  T + LAT_LAST_TO_RETIRE + j              T + 27 + j
APP RAM write (the retire)           T + LAT_LAST_TO_WRITE + j               T + 29 + j
retire pointer shows the write       T + LAT_LAST_TO_WRITE + j + 1           T + 30 + j
===================================  ======================================  ==============

The finished row state is on ``cnu_mem_state`` with its one-cycle ``cnu_mem_state_valid`` in cycle T + LAT_V2C + 2 (T + 19) and holds there for NB_COLS cycles.

The round trip from the read of a column to its retire, without stalls, is ROUND_TRIP = LAT_LAST_TO_WRITE + NB_COLS - 1 - LAT_CMD_TO_RAM, which is 57 at the default. It must be odd, and at most 61 at the default. brd_top checks both at elaboration. A unit that needs a different latency changes its constant in the package and the round trip is checked again.

Each unit meets its own latencies exactly: brd_mem LAT_CMD_TO_RAM, LAT_ISSUE_DATA and LAT_MEM_WRITE, brd_vnu LAT_VNU_ISSUE and LAT_VNU_RETIRE, brd_cnu LAT_CNU_LAST_TO_NEW (from the V2C list of the last column at its input to the new C2V of column 0 at its output) and the old C2V at LAT_ISSUE_DATA. "On a port in cycle x" means a register updated at the end of cycle x - 1 drives the port during cycle x, except where a row says the data comes straight from a RAM.

Scheduling rules
----------------

brd_sched issues at most one command a cycle and applies these rules before each issue:

* Layer interlock. The read of (layer l+1, group h, column j) covers symbols (P*h + s(l+1, j) + k) mod Z, k = 0 to P-1, of block column j. In layer l these are rows (P*h + d + k) mod Z with d = (s(l+1,j) - s(l,j)) mod Z, which fall in group g1 = ((P*h + d) mod Z) / P and, when d is not a multiple of P, also in g1 + 1 mod GROUPS. The command waits until the retire pointer shows that layer l (by its sequence number) has retired column j of the later of those groups, or has finished. Layers carry an 8-bit sequence number that counts every layer issued, across iterations, attempts and sectors.
* Iteration boundary. After the last command of layer 2 the scheduler waits for the last retire of the iteration, pulses ``sched_term_iter_done`` and waits for ``term_sched_continue`` or ``term_sched_stop``.
* APP sub-banks. Column j lives in sub-bank j mod 2 of every lane. A read reaches the RAM at t + LAT_CMD_TO_RAM, and a retire writes column j' of a group whose last command was at T in cycle T + LAT_LAST_TO_WRITE + j'. When both would use one sub-bank in one cycle the scheduler holds the command for one cycle. The retire never waits.
* Extrinsic banks. Groups take the NUM_EXT_BANKS banks in turn (``ext_bank`` in the command). A group may start on a bank only EXT_BANK_HOLD cycles or more after the last command of the bank's previous group.
* Staging. Before the first command of layer 2 in the first iteration of an attempt, the scheduler waits for ``out_sched_staging_free``.

Command fields
--------------

``issue_cmd_t`` carries layer, group, column, the layer sequence number, the channel buffer, the extrinsic bank, and four flags: first_iter (old C2V is zero), channel_src (layer 0 of the first iteration, APP taken from the channel buffer), first_col and last_col. The same struct travels with the data as the retire context.

Addresses
---------

For command (i, g, j) the window start is w = (P*g + s(i,j)) mod Z and lane k touches symbol c = (w + k) mod Z of block column j (symbol index n = j*Z + c).

* APP. Lane bank b holds the symbols with c mod P = b. In sub-bank j mod 2 the word of lane bank b is (j / 2) * GROUPS + (((w / P) + (b < w mod P ? 1 : 0)) mod GROUPS). Bank b serves lane (b - w) mod P, so the read is rotated down by w mod P and the write rotated back.
* Channel buffer. Symbol n is in bank n mod 16 at word n / 16. The P symbols of one command are in P different banks.
* Row state. Row state of (layer i, group g) is at word i * GROUPS + g, one ``row_state_t`` per lane.
* Staging. Information symbol n is in bank n mod 16 at word n / 16.

Signals between units
---------------------

===========================  ==========  ==========  ==========================================================
signal                       from        to          meaning
===========================  ==========  ==========  ==========================================================
sched_cmd_valid, sched_cmd   brd_sched   mem, cnu    issue command (cycle t)
mem_in_rd_*                  brd_mem     brd_in      channel read: valid, buffer, per-bank enable and address (t+1)
in_mem_rd_data               brd_in      brd_mem     ch_sym_t of each of the 16 banks, the cycle after the read
mem_vnu_valid, _cmd, _app    brd_mem     brd_vnu     rotated APP words of the lanes, with the command (t+6); for a
                                                     channel_src command the channel symbol as A(x) = R(x XOR z)
mem_vnu_ch_hd                brd_mem     brd_vnu     channel hard decision of each lane, used when channel_src
mem_cnu_state_valid, _state  brd_mem     brd_cnu     stored row state of the group, straight from the RAM (t+2)
cnu_vnu_old_valid, _old      brd_cnu     brd_vnu     old C2V of each lane (t+6), zero in the first iteration
vnu_cnu_valid, _cmd, _list   brd_vnu     brd_cnu     V2C lists of the lanes with the command (t+17)
cnu_vnu_new_valid, _ctx,     brd_cnu     brd_vnu     new C2V of each lane in the output phase, with its context
_new
cnu_mem_state_valid,         brd_cnu     brd_mem     finished row state to store, at most one a group
_layer, _group, _state
vnu_mem_valid, _ctx, _app    brd_vnu     brd_mem     new APP words of the lanes with the context (T+27+j)
vnu_hd_valid, _ctx, _old,    brd_vnu     term, out   old and new hard decision of each lane, same cycle as
_new                                                 vnu_mem_valid
mem_sched_retire_valid,      brd_mem     brd_sched   retire pointer: the APP write of that (seq, layer, group,
_seq, _layer, _group,                                column) is done, the cycle after the write
_column
term_sched_start, _buffer    brd_term    brd_sched   start an attempt on that channel buffer (pulse)
sched_term_iter_done         brd_sched   brd_term    every retire of the iteration is written (pulse)
term_sched_continue, _stop   brd_term    brd_sched   stop decision (pulse, one of the two)
term_vnu_start, _offset      brd_term    brd_vnu     offset of the attempt, with the same pulse as the start
in_term_load_*               brd_in      brd_term    ingest hard decisions: valid, buffer, first beat of the
                                                     sector, block column, offset c of the first symbol, hd[2]
in_term_ready_*              brd_in      brd_term    sector loaded: valid, buffer, tag, length error
term_out_valid, _result,     brd_term    brd_out     sector result (valid/ready)
out_term_ready
term_out_decode_active       brd_term    brd_out     an attempt is running (status)
out_term_regs                brd_out     brd_term    live offset, limit and retry registers
out_in_rd_*, in_out_rd_hd    brd_out     brd_in      channel hard decisions of 16 banks at one word, the cycle
                                                     after the read
out_in_release_*             brd_out     brd_in      the buffer is free again (pulse)
in_out_buffer_busy           brd_in      brd_out     buffers in use (status)
out_sched_staging_free       brd_out     brd_sched   the staging holds no sector waiting for output
===========================  ==========  ==========  ==========================================================

Channel buffers
---------------

brd_in loads sectors into the NUM_CH_BUF buffers in turn (0, 1, 2, 0 and so on) and starts a load only when that buffer is free. A buffer stays in use from the first beat of its sector until brd_out releases it after the status beat. brd_term takes sectors in the same order, and brd_out outputs and releases them in that order. In any cycle the ingest, the decoder and the output each touch a different buffer. Early ends of frame are completed by brd_in, which writes erasures into the rest of the buffer before it reports the sector loaded, so the decoder and brd_out never see a partial sector. The ingest hard-decision stream carries each beat's two channel hard decisions. Erasures add nothing to a syndrome and are not sent.

Every beat, an accepted one or an erasure of the fill, is registered for the buffer it goes to and written to two of that buffer's banks in the next cycle. Each buffer has its own write registers, in the generate block ``gen_write[b]`` of brd_in:

============  ==================  ==============================================
register      bits                contents
============  ==================  ==============================================
valid_s1      1                   the buffer's banks write in this cycle
word_s1       CH_ADDR_W           bank address, the beat count divided by 8
pair_s1       3                   bank pair, the beat count modulo 8
symbol_s1     2 x ch_sym_t        the two symbols of the beat, zero in a fill
============  ==================  ==============================================

One shared set of registers drove the data pins of the banks of all three buffers, and in the layout of Z = 32, P = 8 two of those nets shorted in the narrow channels of the macro array (see Synthesis and layout, section Layout at Z = 32, P = 8). With a copy per buffer, each write net reaches only the macros of one buffer, which the layout places as one group. A copy loads only on beats to its own buffer, so no two copies are equivalent and synthesis has no reason to merge them. ``make synth-report`` checks the netlist of ``make synth`` for them, and ``make pnr`` checks its own before the layout starts. The check counts the registers of each buffer by name and traces the inputs of every channel-buffer macro back to registers. It fails if a buffer has no registers of its own, holds other bits than buffer 0, or has a macro that is reached by the write registers of another buffer.

==========================  ===================  ==========================  =======================
netlist                     write registers      macros reached only from    make target
                            per buffer           their own buffer
==========================  ===================  ==========================  =======================
shipped (Z = 304, P = 16)   202 (606 in all)     144 of 144                  ``make synth-report``
Z = 32, P = 8               198 (594 in all)     48 of 48                    ``make synth-report``
==========================  ===================  ==========================  =======================

The Z = 32, P = 8 figures come from ``make synth`` and ``make synth-report`` with ``DEFAULT_CFG_LIST=dv/cfg/z32_p8.f``, which gives the same netlist as the synthesis step of ``make pnr``.

Termination and output
----------------------

brd_term keeps one load syndrome array per channel buffer and one working array. For a loaded sector it either reports it at once (zero load syndrome) or starts an attempt. It starts an attempt only while its own result register is empty, and after an attempt it places the result in that register until brd_out accepts it. brd_out accepts a result only when it is not outputting another sector, and raises ``out_sched_staging_free`` whenever it holds no sector that still needs the staging.

brd_out writes the staging from the hard-decision stream in layer 2 for information columns only (every lane's new hard decision). It reads one staging word and one channel buffer word (all 16 banks) per output beat and counts the information symbols whose output differs from the channel.
