Detector design
===============

The detector is a symbol-level max-log-MAP detector on a 16-state trellis, with branch metrics from pattern-dependent noise prediction. A recursion step (one add and one modulo compare-select) is the most that a 480 MHz stage holds, so a recursion unit advances one bit a cycle. To reach the decoder's rate we cut each sector into windows of W bits and run E engines side by side, each with a forward and a backward unit. brd_det_in writes every input beat into the sample slots of the windows that need it, the engines work on their windows in turn, and brd_det_out puts the windows back into sector order. :doc:`det_interface` gives the rules that decide every output bit. This page explains how the units carry them out.

::

   s_axis ──> brd_det_in ──(sample slots, 2 per engine)──> brd_det_engine x E ──> brd_det_out ──> m_axis
   (8 samples    framing, window slicer,            forward unit, alpha store,     in-order merge,
    a beat)      slot ownership                     backward unit, soft output     one beat a cycle
                        brd_det_regs (APB4, shadow set, two banks, counts) ──> engines

Windows and engines
-------------------

Window j of a sector covers bits jW to (j + 1)W - 1. Its forward pass starts A bits early with all states equal, which is enough for the metrics to forget the arbitrary start, and its backward pass starts A bits after the window for the same reason. At the sector start and end there is nothing to acquire, so the passes start there with all states equal. Each window thus needs the samples from jW - A - 2 (two more for the predictor history) to (j + 1)W + A - 1. Because W is larger than 2A + 2, a sample belongs to at most two windows.

Windows are counted across sectors (g), and window g goes to engine g mod E. Counting across sectors keeps the engines evenly loaded when sectors are short. An engine spends W + A cycles on a window in each pass, and its forward unit works on one window while its backward unit works on the one before, so E engines give E W / (W + A) bits a cycle. At the default that is 6.86 bits a cycle, or about 5,320 cycles for a sector of 36,480 bits against the 5,700 of the decoder's rate. The input of 8 samples a beat is throttled to this rate by ``s_axis_tready``.

Sample slots
------------

Each engine has two sample slots of flops, and window g uses slot (g div E) mod 2 of its engine. A slot holds PRE + W + POST samples in rows of 8, where PRE = 8 ceil((A + 2) / 8) and POST = 8 ceil(A / 8) round the acquisition regions up to whole beats (33 rows at the default). Row r of window j holds sector samples jW - PRE + 8r to jW - PRE + 8r + 7, so every beat lands in a row as it arrives, with no shifting.

brd_det_in writes each accepted beat into up to three regions: the core of its own window, the post region of the window before (the first A samples of a window) and the pre region of the window after (the last PRE samples of a window). W is at least PRE + POST, so at most two of these are written by one beat, always in two different engines. A slot is taken by the first write of its window and given back by its engine when the backward pass has read its last sample. A beat whose first write into a slot finds that slot still in use is held by ``s_axis_tready``. When a sector ends before the window whose pre region was already written, that slot is simply free again, and the next window, which has the same number g, reuses it.

A window opens with its first core beat, carrying its sector's tag, whether it is the sector's first window and the bank of its sector. It closes once the slicer will write nothing more into its slot, with the number of core beats, the number of post samples (A, or fewer when the sector ends within the next window), and whether it is the sector's last window and ended on tlast.

The forward unit of an engine starts as soon as its window opens, which is on the first core beat, and follows the slicer's write pointer, reading one sample a cycle while the slicer writes eight. It waits only if it catches up. Its first read of a window fetches the row that holds the two history samples, and the same port also returns the first sample of the following row, so the first branch needs no read of its own. The recursion takes its start together with that first step (brd_det_acs steps from all-zero metrics when start and step come together), which keeps a window to W + A cycles. A third slot would have let the input run a whole window period ahead of the forward unit, which delays the last window of a sector by about 640 cycles (design review row D1).

Branch metrics and recursions
-----------------------------

brd_det_bmu forms the 32 branch metrics of one bit in a five-stage pipeline: the 24 products of the eight predictor filters, their sums F, the distance from each branch mean limited to DMAX, its square, and the shift, bias and saturation. The bank bit travels with the samples, so each stage uses the parameters of its own window. The saturation comes after the bias is added, not before it, so that BM_MAX bounds every branch metric and with it the spread of the recursion below. Note that the limit DMAX only sizes the squarer: any distance at or above it saturates the metric anyway, so no output can show it.

brd_det_acs is the radix-2 recursion. Its metrics are PM_W-bit numbers that wrap, and two candidates are compared by the sign of their wrapped difference, so no normalization sits in the loop. This is correct as long as two candidates never differ by half the range or more. A branch metric is at most BM_MAX, and every state reaches every other in four bits, so the 16 metrics spread over at most 4 BM_MAX and two candidates differ by at most 5 BM_MAX = 1,275, below 2,048 at PM_W = 12 (design review row D3, proved in ``make formal``).

Alpha store, backward unit and soft output
-------------------------------------------

The forward unit writes the 16 metrics of every symbol boundary of the core into one of two alpha buffers (ping-pong, one RAM wrapper each), one word every fourth cycle. The backward unit starts once the window has closed, an output slot is free and the forward pass of the window is near its end. After the close the forward pass never waits, so its last alpha write is a known number of cycles away, and the backward pass reads its first alpha word only after acquiring over the P post samples. The forward unit therefore flags a closed window when at most P of its reads are left, and the backward pass may start in the next cycle. Its first alpha read then comes at least two cycles after the last alpha write, one more than the single-port RAM needs. A window without post samples (the last of its sector) waits for the end of its forward pass. At the default the backward pass starts about 30 cycles before the forward pass ends. Without this head start, the release of the sample slot, the slicer's pre rows and the open of the next window in that slot would hold the forward unit for a few cycles every window. The backward pass acquires over the post region, then at every symbol boundary reads the stored alpha word and hands both metric sets to the soft-output pipeline.

The soft output forms the alpha and beta differences to state 0, which fit in PM_W bits, and adds them one bit wider. The hard decision is the symbol value of least sum (the lowest one on ties), and each reliability is the difference to it, scaled by GAIN, rounded, shifted right by GAIN_SHIFT and saturated at 63. The backward unit produces a window's symbols last first, so the pipeline pairs them and writes each pair at its own address of an output slot.

Output merge
------------

brd_det_out keeps its own window count g and reads window g from engine g mod E, output slot (g div E) mod 2, one beat a cycle into a short FIFO. The output therefore leaves in sector order, with one output beat for every input beat, the sector's tag on every beat and tlast where the input had it.

Registers and parameter banks
-----------------------------

The branch metric tables, GAIN and GAIN_SHIFT form one parameter set. Software writes a shadow copy and then sets COMMIT. There are two active banks, and each window carries the bank of its sector. brd_det_regs counts the windows in flight of each bank, from the first core beat of a window to its last output beat, and copies the shadow into the idle bank only when its count is zero. The copy serves the first sector whose first beat is accepted after it, so no window ever sees its parameters change (design review rows D2 and D4). Until the copy the commit is pending, STATUS shows it, and writes to the shadow are refused with PSLVERR.

Waits
-----

Every wait depends only on a stage further down or on an earlier window: the slicer waits for a free sample slot, the forward unit for its window to open, for the write pointer and for a free alpha buffer, the backward unit for the forward pass of its window, the close and a free output slot, and the merge for the next window in order. The chain therefore has no cycle, and the output is never blocked by the input.
