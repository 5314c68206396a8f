Detector interface
==================

brd_det_top is a pattern-dependent noise-predictive soft-output detector. It takes the equalized read-back samples of a sector, one sample per written bit, and produces the stream that the decoder (brd_top) takes at its input: for every 4-bit symbol a hard decision and 15 reliabilities of 6 bits, two symbols a beat. It has one clock, one reset, an AXI4-Stream input of samples, an AXI4-Stream output of symbols and an APB4 register port, all synchronous to ``clk``. This page gives what is seen at the ports, and every rule needed to compute the output bit for bit. :doc:`det_design` describes how the units do it.

Parameters
----------

The parameters are those of brd_det_top. Only the default ships.

==========  =========  =============================================================
name        default    meaning and range
==========  =========  =============================================================
SAMPLE_W    8          sample width, 6 to 8
W           192        window length in bits, a multiple of 8
A           32         acquisition length in bits, a multiple of 4
E           8          engines, 2 to 8
N_BITS      36,480     bits of a full sector, a multiple of 8
==========  =========  =============================================================

W must be at least PRE + POST, where PRE = 8 * ceil((A + 2) / 8) and POST = 8 * ceil(A / 8), and W/8 must be below 256. At the default PRE = 40 and POST = 32. Fixed word lengths are set in ``brd_det_pkg``:

============  =======  ===============================================================
name          value    meaning
============  =======  ===============================================================
BM_SHIFT      12       right shift of the squared branch distance
BM_MAX        255      saturation of a branch metric, bias included
PM_W          12       path metric width, modulo arithmetic
============  =======  ===============================================================

Ports
-----

==================  =====  ============  ==========================================================
port                dir    width         meaning
==================  =====  ============  ==========================================================
clk                 in     1             clock, 480 MHz
rst_n               in     1             asynchronous reset, active low
s_axis_tvalid       in     1             input beat valid
s_axis_tready       out    1             input beat accepted when both are high
s_axis_tdata        in     8 * SAMPLE_W  eight samples
s_axis_tlast        in     1             last beat of a sector
s_axis_tuser        in     16            sector tag, taken from the first beat of a sector
m_axis_tvalid       out    1             output beat valid
m_axis_tready       in     1             output beat accepted when both are high
m_axis_tdata        out    192           two symbols in the decoder's input format
m_axis_tlast        out    1             high where the input beat had tlast
m_axis_tuser        out    16            the sector's tag
apb_psel            in     1             APB4 select
apb_penable         in     1             APB4 enable
apb_pwrite          in     1             APB4 write
apb_paddr           in     12            byte address
apb_pwdata          in     32            write data
apb_pstrb           in     4             write byte strobes
apb_pprot           in     3             protection type, ignored
apb_prdata          out    32            read data
apb_pready          out    1             high except in reset, so there are no wait states
apb_pslverr         out    1             error response
==================  =====  ============  ==========================================================

Input stream
------------

Beat b of a sector carries samples 8b to 8b + 7, sample 8b + i in bits SAMPLE_W * i + SAMPLE_W - 1 to SAMPLE_W * i as a two's complement value. Sample k is the read-back value of written bit k. A sector ends at the first of these:

* a beat with ``s_axis_tlast`` high. A sector shorter than N_BITS / 8 beats is an early-ended sector and counts as a length error.
* beat N_BITS / 8 - 1 with ``s_axis_tlast`` low. The sector closes there, counts as a length error, and the next beat starts the next sector. A tlast on exactly that beat is a normal sector.

The sector length L is 8 times its number of beats. The tag is ``s_axis_tuser`` of the first beat. ``s_axis_tready`` is low while a sample slot that the beat needs is still in use, and in reset. No beat is ever dropped.

Output stream
-------------

Every input beat gives exactly one output beat, in the same order. Output beat b of a sector carries symbols 2b and 2b + 1, where symbol m is made of bits 4m to 4m + 3. ``m_axis_tlast`` is high exactly on the output beat of an input beat that had tlast, so a sector closed at N_BITS / 8 beats without tlast also ends without tlast on the output. ``m_axis_tuser`` holds the sector's tag on every beat.

The data is in the decoder's input format. Symbol 2b is in bits 93 to 0 and symbol 2b + 1 in bits 189 to 96, and bits 95, 94, 191 and 190 are zero. Within a symbol, bits 3 to 0 hold the hard decision z and bits 4 + 6 * (eta - 1) + 5 to 4 + 6 * (eta - 1) hold the reliability R(eta) for eta = 1 to 15.

Detection rules
---------------

These rules define the output bit for bit. Every quantity is an integer.

Trellis. Bit i of a symbol value v is written bit 4m + i, so the first bit written is the least significant. The state before bit k is s = b(k-1) * 8 + b(k-2) * 4 + b(k-3) * 2 + b(k-4), and bit b(k) leads to the state b(k) * 8 + floor(s / 2). The branch of bit k from state s is the pattern p = b(k) * 16 + s, and its predictor set is c = floor(p / 4), the bits b(k), b(k-1) and b(k-2). The state at boundary 4m + 4 is the value of symbol m.

Branch metric. Samples before the first of a sector count as zero, y(k) = 0 for k < 0. For set c, F(c, k) = q(c, 0) * y(k) + q(c, 1) * y(k-1) + q(c, 2) * y(k-2), with signed 8-bit coefficients q. With the signed 16-bit mean M(p) and the unsigned 8-bit bias B(c) of the branch's set, D, the magnitude of F(c, k) - M(p), is limited to DMAX = 1,024 (the smallest value whose square shifted by BM_SHIFT exceeds BM_MAX), and BM(p, k) = min(BM_MAX, floor(D * D / 2^BM_SHIFT) + B(c)).

Recursions. Path metrics are PM_W-bit values that wrap. Metric a is better than metric b when (a - b) mod 2^PM_W, read as a PM_W-bit two's complement number, is negative, and either may be kept when they are equal. The forward recursion gives each state s' = b * 8 + t (t from 0 to 7) the better of alpha(s) + BM(b * 16 + s, k) over its two predecessors s = 2t and s = 2t + 1, all modulo 2^PM_W. The backward recursion gives each state s the better of BM(b * 16 + s, k) + beta(b * 8 + floor(s / 2)) over b = 0 and 1. A recursion that starts with all states equal gives the same output whatever the start value, so the model starts at zero.

Windows. The sector is cut into windows of W bits. Window j covers bits jW to min((j + 1)W, L) - 1, so a sector has ceil(L / W) windows and only its last can be shorter. For window j:

* the forward recursion starts at bit jW - A with all states equal, or at bit 0 for j = 0, and runs to the window's last bit. Alpha at boundary 4m + 4 is the metric after bit 4m + 3.
* the backward recursion starts with all states equal at boundary min((j + 1)W + A, L) and runs down to bit jW + 4. Beta at boundary k covers bits k and later, so it is the metric once bit k has been processed, and the start value at the start boundary.

Soft output. For symbol m of the window, with alpha and beta at boundary 4m + 4, da(v) = alpha(v) - alpha(0) and db(v) = beta(v) - beta(0) are read modulo 2^PM_W as PM_W-bit two's complement numbers, and L(v) = da(v) + db(v) exactly. The hard decision z is the v of least L, the lowest v on ties. For eta = 1 to 15, d = L(z XOR eta) - L(z) and R(eta) = min(63, floor((GAIN * d + r) / 2^GAIN_SHIFT)) with r = 2^(GAIN_SHIFT - 1), or r = 0 when GAIN_SHIFT is 0. GAIN, GAIN_SHIFT, q, M and B are those of the parameter bank of the sector.

The bound of a candidate. A branch metric is at most BM_MAX, and every state can be reached from every other in four bits, so after the start the metrics of the 16 states spread over at most 4 * BM_MAX = 1,020. Two candidates of one compare then differ by at most 5 * BM_MAX = 1,275, below 2^(PM_W - 1) = 2,048, so every compare of the modulo recursion decides as the true metrics would.

Registers
---------

The registers are 32 bits wide at word addresses. ``apb_pready`` is high outside reset. An address is unmapped when it names no register or is unaligned. Reads of an unmapped address return zero with PSLVERR. A write to an unmapped address, to a read-only register, of an illegal value, or to a parameter register while a commit is pending is refused with PSLVERR and changes nothing. Bytes whose PSTRB bit is low keep their value, and the merged word is checked. ``apb_pprot`` is ignored.

=============  ==================  ======  ==========  ===================================================================
offset         name                access  reset       fields
=============  ==================  ======  ==========  ===================================================================
0x000          ID                  RO      0x42445431  block identifier
0x004          CTRL                WO      0x0         bit 0 COMMIT, bit 1 CLEAR (write 1 to act), reads 0 without error, other bits must be 0
0x008          STATUS              RO      0x0         bit 0 commit pending, bit 1 active bank, bit 2 sector open (from the cycle after a sector's first beat is accepted to the cycle its last beat is accepted), bits 15:8 windows in flight on bank 0, bits 23:16 on bank 1, other bits 0
0x00C          GAIN                RW      0x001       bits 7:0 GAIN, bits 11:8 GAIN_SHIFT, other bits must be 0
0x010          SECTOR_COUNT        RO      0           sectors whose last input beat was accepted
0x014          LENGTH_ERROR_COUNT  RO      0           of those, the sectors with a length error
0x100 + 4c     SET[c], c = 0 to 7  RW      0           bits 7:0 q(c, 0), 15:8 q(c, 1), 23:16 q(c, 2), 31:24 B(c)
0x200 + 4p     MEAN[p], p = 0..31  RW      0           bits 15:0 M(p), other bits must be 0
=============  ==================  ======  ==========  ===================================================================

GAIN, SET and MEAN are the shadow parameter set that software writes and reads. A write of CTRL with COMMIT high while a commit is pending is refused with PSLVERR, and so is any part of it, CLEAR included. CTRL bits written together act together.

Timing. The read data and PSLVERR of an access are formed in its setup phase and held for its access phase, so a read returns the value the register holds in the setup cycle. A write takes effect at the clock edge that ends its access phase.

Counters. A sector is counted in the cycle after its last input beat is accepted, so a read whose setup cycle is two or more cycles after the acceptance includes it. A CLEAR in access cycle t sets both counters to the sectors counted in cycle t, which are kept. The counters wrap at 2^32.

Parameter banks
---------------

The detector holds two active banks besides the shadow. Each sector uses one bank for all its windows, the bank that is active in the cycle its first beat is accepted. A window is in flight from the cycle its first core beat is accepted (beat jW/8 of its sector) to the cycle its last output beat is accepted, and STATUS shows the count of each bank.

A COMMIT write whose access phase is cycle t makes the commit pending from cycle t + 1. In every cycle t' in which the commit is pending and the idle bank (the one not active) has no window in flight, the shadow is copied into the idle bank at the end of t', that bank becomes active from t' + 1, and the commit is no longer pending from t' + 1. A first beat accepted in t' takes the bank that was active in t', so the copy serves the first sector whose first beat is accepted after it. The counts are registers: the count of a bank in cycle t' holds every window that opened before t' and whose last output beat was not accepted before t'. A bank is never written while it has a window in flight.

The outcomes of accesses that meet:

=============================================================  ===============================================================
case                                                           outcome
=============================================================  ===============================================================
COMMIT access in the cycle a first beat is accepted            the sector takes the bank active before the copy
COMMIT while one is pending                                    PSLVERR, no effect
write of GAIN, SET or MEAN while pending                       PSLVERR, no effect, reads return the shadow unchanged
read of GAIN, SET or MEAN while pending                        the shadow, no error
two commits around a one-beat sector                           each copy waits until the idle bank has no window in flight
copy in the cycle the last window of the idle bank leaves      no copy in that cycle, the count is zero from the next
CLEAR in the cycle a sector is counted                         the counter holds 1 after the clear
COMMIT and CLEAR in one write, not pending                     both act
write whose setup cycle sees the commit pending                refused with PSLVERR, even if the copy ends that cycle
window opening on a bank while the other bank is being copied  cannot happen, the open sector keeps its bank's count above zero
=============================================================  ===============================================================

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage synchronizer, so the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. Reset aborts every sector in flight, discards every sample and output slot, and returns the shadow, both banks, the registers and the counters to their reset values. Both banks reset to the shadow's reset values. While the block is in reset ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low, so an APB access that meets a reset is held until it ends and is then answered from the reset state. From the first cycle after reset every port works: an input beat can be accepted and an APB access completes.

Throughput and latency
----------------------

With the input never idle and the output never held, a default sector takes at most 5,700 cycles on average over 200 back-to-back sectors, and the last output beat of a sector leaves at most 600 cycles after its last input beat is accepted.
