Equalizer interface
===================

brd_eq_top is an adaptive FIR equalizer with digital timing recovery. It takes the raw ADC samples of one read, taken by a clock that is not locked to the written bits, and gives the stream that the detector (brd_det_top) takes at its input: one equalized sample per written data bit, eight a beat, starting at bit 0 of the sector. It finds the bit timing itself by interpolation, adapts its FIR by sign-error LMS, and finds the data by the sync mark. It has one clock, one reset, an AXI4-Stream input of ADC samples, an AXI4-Stream output of equalized samples and an APB4 register port, all synchronous to ``clk``. This page gives what is seen at the ports and every rule needed to compute the output bit for bit. :doc:`eq_design` describes how the units do it.

Parameters
----------

The parameters are those of brd_eq_top. Only the default ships.

===========  =========  ==================================================================
name         default    meaning and range
===========  =========  ==================================================================
ADC_W        7          ADC sample width, 6 to 8
OUT_W        8          output sample width (the detector's SAMPLE_W), 6 to 8
N_TAPS       10         FIR taps, 6 to 14
INTERP_TAPS  6          interpolator taps a phase, 4, 6 or 8
N_BITS       36,480     data bits of a sector, a multiple of 8, at least 8
===========  =========  ==================================================================

Fixed values are set in ``brd_eq_pkg``. They are part of this specification, and the C model uses the same values.

=============  ==============================  ========================================================
name           value                           meaning
=============  ==============================  ========================================================
PHASES         32                              interpolator phases a sample
H_SHIFT        7                               interpolator coefficients are in units of 2^-7
X_W            ADC_W + 3                       interpolated sample width, two bits below the ADC LSB
P_FRAC         20                              fraction bits of a position and of the period T
I_FRAC         28                              fraction bits of the loop integrator
COEF_W         10                              FIR coefficient width
COEF_FRAC      8                               FIR coefficients are in units of 2^-8
FIR_SHIFT      COEF_FRAC + 2 + ADC_W - OUT_W   right shift of the FIR sum
LMS_FRAC       14                              extra fraction bits of the LMS accumulators
ACC_W          COEF_W + LMS_FRAC               LMS accumulator width
MAIN_TAP       floor((N_TAPS - 1) / 2)         the held tap
D_T            32                              loop delay in interpolated beats
D_L            32                              LMS delay in interpolated beats
ANGLE_W        12                              angles in units of 1/4,096 of a turn
CORDIC_STEPS   10                              CORDIC iterations
=============  ==============================  ========================================================

Ports
-----

==================  =====  ============  ==========================================================
port                dir    width         meaning
==================  =====  ============  ==========================================================
clk                 in     1             clock, 480 MHz
rst_n               in     1             asynchronous reset, active low
s_axis_tvalid       in     1             input beat valid
s_axis_tready       out    1             input beat accepted when both are high
s_axis_tdata        in     8 * ADC_W     eight ADC samples
s_axis_tlast        in     1             last beat of a read
s_axis_tuser        in     16            read tag, taken from the first beat of a read
m_axis_tvalid       out    1             output beat valid
m_axis_tready       in     1             output beat accepted when both are high
m_axis_tdata        out    8 * OUT_W     eight equalized samples
m_axis_tlast        out    1             last beat of a sector
m_axis_tuser        out    16            the read's tag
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

Streams
-------

Input beat b of a read carries ADC samples 8b to 8b + 7, sample 8b + i in bits ADC_W * i + ADC_W - 1 to ADC_W * i as a two's complement value. A read is the beats from a first beat up to the first of these:

* a beat with ``s_axis_tlast`` high;
* beat READ_BEATS_MAX - 1 with ``s_axis_tlast`` low. The read closes there with a length error, and the next beat starts a new read. A tlast on exactly that beat is a normal end.

L is the number of input beats of the read, so the read holds ADC samples r(0) to r(8L - 1). The tag is ``s_axis_tuser`` of the first beat. No input beat is ever dropped.

Every read gives exactly one output sector, in read order, with the read's tag in ``m_axis_tuser`` on every beat and ``m_axis_tlast`` on its last beat. Output beat b of a sector carries output samples 8b to 8b + 7, sample 8b + i in bits OUT_W * i + OUT_W - 1 to OUT_W * i. What the sector holds depends on the read's outcome:

=====================================================  =======================================================================  ==================
outcome                                                output sector                                                            counters
=====================================================  =======================================================================  ==================
mark found, N_BITS data samples formed                 N_BITS / 8 beats, sample i = y(k_end + 1 + i)                            READ
mark found, n < N_BITS data samples formed             max(1, ceil(n / 8)) beats, the n samples, zeros after them               READ, SHORT_READ
no mark in the SYNC beats, or the read ends first      one beat of zero samples                                                 SYNC_MISS
read closed at READ_BEATS_MAX beats                    as the rows above, for the read as closed                                LENGTH_ERROR also
=====================================================  =======================================================================  ==================

A sector of a read that found its mark always has at least one beat, even when the mark ends at the last formed sample. The symbols k_end, y and n are defined below.

Equalization rules
------------------

These rules define the output bit for bit. Every quantity is an integer unless it is named a position. A right shift ``>>`` is arithmetic and rounds towards minus infinity. sat_W(v) limits v to the W-bit two's complement range. Every register named below is the value sampled at the read's first beat (see Registers). Each read starts from the same state, except for the FIR coefficients, which carry from read to read.

Interpolated beats
~~~~~~~~~~~~~~~~~~

The equalizer forms interpolated beats m = 0, 1, 2, ... of a read. Beat m holds the interpolated samples x(8m) to x(8m + 7), and sample 8m + j sits at the position p(m, j) = P(m) + j * T(m), a number of ADC samples with P_FRAC fraction bits. P(m) and T(m) are given by the timing loop below. A position p splits into the sample index n = floor(p) and the phase h = floor((p - n) * PHASES), the top five fraction bits.

Beat m is formed when every sample it needs is in the read, that is when floor(p(m, 7)) + INTERP_TAPS / 2 <= 8L - 1. Positions only grow, so the formed beats are m = 0 to M - 1 for some M >= 0. A sample index k >= 8M of x or y does not exist.

Interpolation
~~~~~~~~~~~~~

With n and h of position p, and S = INTERP_TAPS / 2 - 1::

    acc  = sum over t = 0 .. INTERP_TAPS - 1 of H[h][t] * r(n - S + t)
    x    = sat_X_W((acc + 16) >> 5)

H is the constant table of ``brd_eq_interp_pkg``, signed 9-bit values in units of 2^-H_SHIFT, generated by ``scripts/gen_eq_interp.py`` for each INTERP_TAPS. Phase h interpolates at the fraction mu = h / PHASES. For tap t the offset is u = t - S - mu, and the unrounded weight is sinc(u) * (1 + cos(pi * u / (INTERP_TAPS / 2 + 0.5))) / 2 with sinc(u) = sin(pi u) / (pi u) and sinc(0) = 1. The weights of a phase are scaled so that they sum to 128, each is rounded to the nearest integer (halves away from zero), and then the tap of largest magnitude (the lowest t on ties) is set to 128 minus the sum of the others, so every phase sums to exactly 128. The table in the package is the authority.

x has two fraction bits below the ADC LSB. The start position P(0) = S * 2^P_FRAC puts the first tap of sample 0 on r(0), so no sample before the read is ever needed.

FIR
~~~

x(k) = 0 for k < 0, so every read starts with an empty FIR. Beat m uses one coefficient set c(0) to c(N_TAPS - 1) for all its samples, signed COEF_W-bit values (see Adaptation)::

    acc  = sum over i = 0 .. N_TAPS - 1 of c(i) * x(k - i)
    y(k) = sat_OUT_W((acc + 2^(FIR_SHIFT - 1)) >> FIR_SHIFT)

y(k) is the equalized sample, and every later rule uses it. y(k) = 0 for k < 0. With the main tap at 1.0 (256), full scale of the ADC maps to full scale of the output.

Modes
~~~~~

Each beat of a read has a mode that follows from beat counts and from the mark. With G = 2^ZPS_GAP_LOG2:

==========  ==============================================================  ==========================================
mode        beats                                                           decisions and loop
==========  ==============================================================  ==========================================
ZPS         m < M_J, where M_J = ZPS_START + 2G + floor(ZPS_BEATS / 2)      loop frozen, two tone windows measured
ACQ         M_J <= m < M_S, where M_S = M_J + ACQ_BEATS                     preamble-aided, acquisition gains
SYNC        M_S <= m < M_S + SYNC_BEATS, up to and including m_f            preamble-aided, tracking gains, mark search
DATA        m_f < m <= m_d                                                  FDTS/DF decisions, tracking gains, LMS
DRAIN       every other beat                                                no timing error, no LMS
==========  ==============================================================  ==========================================

m_f is the beat in which the mark is found (below), and m_d = min(floor((k_end + N_BITS) / 8), M - 1) is the beat that holds the last data sample formed.

Preamble-aided decisions
~~~~~~~~~~~~~~~~~~~~~~~~

sgn(v) is +1 for v >= 0 and -1 otherwise. In ACQ and SYNC beats the ideal value of sample k is d(k) = TARGET1 * sgn(y(k)). A beat m is regular when sgn(y(8m + j)) differs from sgn(y(8m + j - 2)) for every j = 0 to 7 (y(k) = 0 for k < 0 counts as positive), that is when its signs follow the period of the 1100 preamble. The timing error of an ACQ or SYNC beat is::

    TE(m) = sum over j = 0 .. 7 of y(k - 1) * d(k) - y(k) * d(k - 1),  k = 8m + j

when the beat is regular, and 0 when it is not. For j = 0, d(k - 1) is the preamble-aided ideal value of the last sample of the previous beat, TARGET1 * sgn(y(8m - 1)).

Data decisions (FDTS/DF)
~~~~~~~~~~~~~~~~~~~~~~~~

Written bits are b in {0, 1} and a = 2b - 1. The bits at k_end - 2, k_end - 1 and k_end are the last three mark bits, b(k_end - q) = mark bit SM_LEN - 1 - q. For every k > k_end in turn, the decision b(k) is made from y(k), y(k + 1) and y(k + 2) and the two decisions before it. For each of the eight paths (b0, b1, b2) of bits k, k + 1 and k + 2, with a0, a1, a2 their NRZ values::

    e0 = y(k)     - (TARGET0 * a0 + TARGET1 * a(k - 1) + TARGET2 * a(k - 2))
    e1 = y(k + 1) - (TARGET0 * a1 + TARGET1 * a0       + TARGET2 * a(k - 1))
    e2 = y(k + 2) - (TARGET0 * a2 + TARGET1 * a1       + TARGET2 * a0)
    metric = e0^2 + e1^2 + e2^2

b(k) = 1 when the least metric of the four paths with b0 = 1 is below the least metric of the four with b0 = 0, and b(k) = 0 otherwise, so a tie decides 0. The ideal value of a DATA sample is d(k) = TARGET0 * a(k) + TARGET1 * a(k - 1) + TARGET2 * a(k - 2), defined for k >= k_end.

A DATA beat m has a timing error and an LMS update only when beat m + 1 is formed, because its last two decisions need y of that beat. Its timing error is TE(m) of the formula above with these ideal values, which for the first DATA beat reaches back to d(8m - 1), defined because 8m - 1 >= k_end. A DATA beat without beat m + 1, and every ZPS and DRAIN beat, has TE(m) = 0.

Zero-phase start
~~~~~~~~~~~~~~~~

The preamble is a tone at a quarter of the bit rate. Window A is beats ZPS_START to ZPS_START + ZPS_BEATS - 1 and window B the same beats plus G. For each window::

    I = sum over its beats of y(8m) - y(8m + 2) + y(8m + 4) - y(8m + 6)
    Q = sum over its beats of y(8m + 3) - y(8m + 1) + y(8m + 7) - y(8m + 5)

and its angle theta = cordic(I, Q), the angle of the vector (I, Q) in units of 1/4,096 of a turn. The CORDIC is exact as follows. x = 4I and y = 4Q (two guard bits). When I >= 0, z = 0. When I < 0 and Q >= 0, (x, y, z) becomes (4Q, -4I, 1,024). When I < 0 and Q < 0, (x, y, z) becomes (-4Q, 4I, 3,072). Then for s = 0 to CORDIC_STEPS - 1 with the angle table A = (512, 302, 160, 81, 41, 20, 10, 5, 3, 1): when y >= 0, x' = x + (y >> s), y' = y - (x >> s) and z' = z + A(s), otherwise x' = x - (y >> s), y' = y + (x >> s) and z' = z - A(s). theta is z mod 4,096 after the last step. Every intermediate value fits in OUT_W + 10 bits, so no step wraps.

From the two angles::

    delta = ((theta_B - theta_A + 2048) mod 4096) - 2048        frequency error, -2,048 to 2,047
    phase = ((theta_B + delta) mod 4096) mod 1024 - 512          phase error extrapolated to beat M_J, -512 to 511
    dT    = -delta * 2^(15 - ZPS_GAP_LOG2)                       in units of 2^-I_FRAC
    dP    = -phase * 2^10                                        in units of 2^-P_FRAC

The samples are on target when the tone is sampled 45 degrees from its peaks, which is theta = 512 modulo 1,024 (the bit is left to the mark). dT and dP are added in the step into beat M_J below. A read whose beat M_J - 1 is not formed never reaches ACQ.

Timing loop
~~~~~~~~~~~

The loop runs in beats. Its state is the integrator F, with I_FRAC fraction bits, and the position P. T(m) = F(m) >> (I_FRAC - P_FRAC). At the start of a read F(0) = FREQ_INIT * 2^(I_FRAC - P_FRAC) and P(0) = S * 2^P_FRAC. The step into beat m >= 1 uses the timing error of beat m - D_T, u = -TE(m - D_T), or u = 0 when m < D_T, with the gains (KP, KI) of the mode of beat m - D_T, the beat whose error it is: KP_ACQ and KI_ACQ when beat m - D_T is an ACQ beat, and KP_TRK and KI_TRK otherwise::

    prop  = clamp((u * 2^8) >> KP, -2^19, 2^19 - 1)     or 0 when KP = 31
    step  = (u * 2^8) >> KI                              or 0 when KI = 31
    F(m)  = clamp(F(m - 1) + step + (dT if m = M_J), F_MIN, F_MAX)
    P(m)  = P(m - 1) + 8 * T(m - 1) + prop + (dP if m = M_J)

F_MIN = (2^P_FRAC - 2^(P_FRAC - 4)) * 2^(I_FRAC - P_FRAC) and F_MAX = (2^P_FRAC + 2^(P_FRAC - 4)) * 2^(I_FRAC - P_FRAC), so T stays within 1 +/- 1/16. Every sum is exact before the clamp. So the correction that beat m sees holds the timing errors of the read's beats up to m - D_T and no other, whatever the stalls and idles at the ports.

Mark search
~~~~~~~~~~~

The mark has SM_LEN bits, mark bit l = SYNC_PATTERN bit l, written in order from l = 0. The written preamble ends in 00 just before the mark. With a(l) = 2 * mark bit l - 1 and a(-1) = a(-2) = -1, the weights are w(l) = (a(l) + 2a(l - 1) + a(l - 2)) / 2, each -2, -1, 0, 1 or 2. For a SYNC beat m and offset o = 0 to 7::

    C(m, o) = sum over l = 0 .. SM_LEN - 1 of w(l) * y(8m + o - SM_LEN + 1 + l)

The mark is found in the first SYNC beat m that has an offset with C(m, o) >= SYNC_THRESH, at the least such offset. Then m_f = m and k_end = 8m_f + o, the sample of the last mark bit. Data sample i of the sector is y(k_end + 1 + i), and n = min(N_BITS, 8M - 1 - k_end) data samples are formed. A read whose SYNC beats end without a mark, or whose formed beats end first, is a sync miss.

Adaptation
~~~~~~~~~~

Every coefficient c(i) is the top COEF_W bits of an ACC_W-bit accumulator, c(i) = acc(i) >> LMS_FRAC. The interpolated beats of all reads form one stream in order, g = 0, 1, 2, ... from reset. Beat g uses the coefficients after the updates of the beats up to g - D_L. An update comes from a DATA beat with a next beat (above) whose samples are all data samples (8m + 7 <= k_end + N_BITS), in a read with LMS_EN set. With sgn3(e) = +1, 0 or -1 for e > 0, e = 0 and e < 0, e(k) = y(k) - d(k) and x(k) = 0 for k < 0::

    G(i)     = sum over j = 0 .. 7 of sgn3(e(k)) * x(k - i),  k = 8m + j
    acc(i)   = clamp(acc(i) - ((G(i) * 2^4) >> LMS_MU), -2^(ACC_W - 1), 2^(ACC_W - 1) - 1)

for every tap i other than MAIN_TAP and its two neighbours. MAIN_TAP is never updated. The neighbours take one common update from Gn = (G(MAIN_TAP - 1) + G(MAIN_TAP + 1)) >> 1: both subtract (Gn * 2^4) >> LMS_MU, unless either result would leave the accumulator's range, in which case neither changes. So the difference of the two neighbours stays as it was loaded.

After reset every accumulator holds its reset coefficient (the reset value of COEF[i], see Registers) times 2^LMS_FRAC. A COEF_LOAD that a read takes (see Registers) sets acc(i) = COEF[i] * 2^LMS_FRAC before the read's first beat, and drops every update of an earlier beat not yet applied. A read with no formed beat passes its load on in the same way to the next formed beat.

Readback
~~~~~~~~

For each read that found its mark, the coefficients used by beat m_d, T(m_d), phase and delta are latched, and COEF_LIVE, FINAL_T and ZPS_PHASE show them from the cycle after the read's last output beat is accepted. A sync miss leaves them unchanged.

Registers
---------

The registers are 32 bits wide at word addresses. ``apb_pready`` is high outside reset. An address is unmapped when it names no register or is unaligned. Reads of an unmapped address return zero with PSLVERR. A write to an unmapped address, to a read-only register or of an illegal value is refused with PSLVERR and changes nothing. Bytes whose PSTRB bit is low keep their value, and the merged word is checked. Fields marked "must be 0" make a write illegal when they are not. ``apb_pprot`` is ignored.

==============  ==================  ======  ============  ===================================================================
offset          name                access  reset         fields
==============  ==================  ======  ============  ===================================================================
0x000           ID                  RO      0x42444551    block identifier
0x004           CTRL                WO      0x0           bit 0 COEF_LOAD, bit 1 CLEAR (write 1 to act), reads 0 without error, other bits must be 0
0x008           STATUS              RO      0x0           bit 0 COEF_LOAD pending, bit 1 read open (from the cycle after a read's first beat is accepted to the cycle its last beat is accepted), other bits 0
0x00C           FREQ_INIT           RW      0x100000      bits 20:0 the start period T in units of 2^-20, 983,040 to 1,114,112, other bits must be 0
0x010           LOOP_GAIN           RW      0x0B070A08    bits 4:0 KP_ACQ, 12:8 KI_ACQ, 20:16 KP_TRK, 28:24 KI_TRK, a field of 31 turns its path off, other bits must be 0
0x014           TARGET              RW      see below     bits 7:0 TARGET0, 15:8 TARGET1, 23:16 TARGET2, each signed, other bits must be 0
0x018           ZPS                 RW      0x00000610    bits 4:0 ZPS_BEATS (1 to 16), 10:8 ZPS_GAP_LOG2 (2 to 7), 23:16 ZPS_START, ZPS_BEATS at most 2^ZPS_GAP_LOG2, other bits must be 0
0x01C           MODE                RW      0x00400048    bits 9:0 ACQ_BEATS, 25:16 SYNC_BEATS (1 to 1,023), other bits must be 0
0x020           SYNC_PATTERN        RW      0xD3638F33    mark bit l in bit l
0x024           SYNC_CTRL           RW      see below     bits 5:0 SM_LEN (3 to 32), 29:16 SYNC_THRESH (1 to 16,383), other bits must be 0
0x028           LMS                 RW      0x00000800    bit 0 LMS_EN, bits 11:8 LMS_MU, other bits must be 0
0x02C           READ_BEATS_MAX      RW      see below     bits 15:0, 1 to 65,535, other bits must be 0
0x030           READ_COUNT          RO      0             reads that found their mark
0x034           SYNC_MISS_COUNT     RO      0             sync misses
0x038           SHORT_READ_COUNT    RO      0             reads that found their mark with fewer than N_BITS data samples
0x03C           LENGTH_ERROR_COUNT  RO      0             reads closed at READ_BEATS_MAX beats without tlast
0x040           FINAL_T             RO      0x100000      bits 20:0 T(m_d) of the last read that found its mark
0x044           ZPS_PHASE           RO      0             bits 11:0 phase, 27:16 delta, each 12-bit two's complement, of that read
0x100 + 4i      COEF[i]             RW      see below     i < N_TAPS, bits COEF_W - 1:0 the shadow coefficient, signed, other bits must be 0
0x200 + 4i      COEF_LIVE[i]        RO      see below     i < N_TAPS, bits COEF_W - 1:0 the latched coefficient, sign-extended to 32 bits
==============  ==================  ======  ============  ===================================================================

The reset values that depend on parameters are TARGET0 = TARGET2 = 5 * 2^(OUT_W - 6) and TARGET1 = 2 * TARGET0 (20, 40 and 20 at the default, the detector's target of 1/4, 1/2 and 1/4 at a peak of 0.625 of full scale), SM_LEN = 32 and SYNC_THRESH = 55 * TARGET0 (1,100 at the default), READ_BEATS_MAX = N_BITS / 8 + 1,024 (5,584 at the default), and COEF[i] and COEF_LIVE[i] = R(i + 6 - MAIN_TAP) with the table R(0) to R(13) = (-4, -6, -1, 2, -112, 71, 364, 72, -112, 3, -2, -7, 0, -5), the MMSE set of the default channel at 14 taps, so every N_TAPS takes the taps around its MAIN_TAP (at the default -1, 2, -112, 71, 364, 72, -112, 3, -2, -7). COEF_LIVE is sign-extended, COEF reads back its COEF_W bits.

Sampling at the first beat. FREQ_INIT, LOOP_GAIN, TARGET, ZPS, MODE, SYNC_PATTERN, SYNC_CTRL, LMS and READ_BEATS_MAX steer a read with the values they hold in the cycle its first beat is accepted. A write whose access phase is in that cycle takes effect at the edge that ends it, so it steers the next read.

COEF_LOAD. A write of CTRL with COEF_LOAD in access cycle t makes a load pending from cycle t + 1. The first read whose first beat is accepted while it is pending takes the shadow (COEF[i]) as it is in that cycle, and the load is no longer pending from the next cycle. A COEF_LOAD in the cycle of a first beat goes to the next read. A COEF_LOAD while one is pending is accepted and changes nothing, except in the cycle of a first beat: that read takes the pending load, and the new one stays pending for the next read. Shadow writes are allowed at any time.

Timing. The read data and PSLVERR of an access are formed in its setup phase and held for its access phase, so a read returns the value the register holds in the setup cycle. A write takes effect at the clock edge that ends its access phase.

Counters. A read is counted in READ_COUNT, SYNC_MISS_COUNT and SHORT_READ_COUNT in the cycle after its last output beat is accepted, so a read access whose setup cycle is two or more cycles after that acceptance includes it. A read closed at READ_BEATS_MAX is counted in LENGTH_ERROR_COUNT in the cycle after its closing input beat is accepted, because its sector can leave before the read has ended at the input. A CLEAR in access cycle t sets every counter to the reads counted in cycle t, which are kept. The counters wrap at 2^32. CLEAR leaves the readback registers as they are.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage synchronizer, so the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. Reset aborts the read in flight, empties the sample window, the pipeline and the output FIFO, returns the loop, the live coefficients, the registers and the counters to their reset values, and restarts the beat stream of the adaptation at g = 0. While the block is in reset ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low, so an APB access that meets a reset is held until it ends and is then answered from the reset state. From the first cycle after reset every port works.

Throughput and latency
----------------------

At most one interpolated beat is formed a cycle and at most one input beat is taken a cycle. When T > 1 an output bubble appears now and then, and when T < 1 ``s_axis_tready`` drops now and then. With 200 back-to-back reads of the default format, input never idle and output never held, ``s_axis_tready`` is high in at least 99% of the cycles with the ADC 0.2% faster than the bit rate, and ``m_axis_tvalid`` is high in at least 99% of the cycles from a sector's first output beat to its last with the ADC 0.2% slower. An output beat that carries a data sample leaves at most 64 cycles after the input beat that completes the last interpolated beat it takes samples from is accepted, output never held. Interpolated beats are formed whole, so for that beat m this is the input beat that holds ADC sample floor(p(m, 7)) + INTERP_TAPS / 2, also when the output beat takes only the first samples of beat m. The rule holds whatever the input does after that beat, with two exceptions, both beats whose tlast depends on how the read ends. The last beat of a short read can wait longer, because its tlast is known only once the read has ended at the input. When the mark ends at offset 7 (k_end = 8m_f + 7), every output beat is a whole interpolated beat and is the last of a short sector if the read forms no further beat, so each beat but the N_BITS/8-th can wait for the read's next interpolated beat or its end.

Default read format
-------------------

The defaults of the registers fit this format, which the C model writes: a preamble of 2,048 bits of the pattern 1100 repeated, ending in 00, the 32-bit mark 0xD3638F33 (bit 0 first), N_BITS data bits and a tail of 64 bits. The read gate opens at a random bit of the first 256 bits of the preamble and closes at the end of the tail. With the defaults M_J = 136 and M_S = 208, the mark is searched for in beats 208 to 271, and at T = 1 it ends in beats 228 to 260. The long preamble lets the ZPS gap of 64 beats and 72 ACQ beats act before the earliest mark. With 1,024 bits no setting locked without marks at the wrong bit in about 1% of reads in the model's lock runs. The reset coefficients find the mark of this format on the channel of PW50/T = 2 that the C model writes.
