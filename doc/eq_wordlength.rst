Equalizer word lengths
======================

The equalizer has a feed-forward datapath (interpolator, FIR, output) and three recursive ones: the loop integrator F, the position P and the LMS accumulators. We size them the way *An Efficient Implementation of Lattice-Ladder Multilayer Perceptrons in Field Programmable Gate Arrays* sizes its fixed-point datapaths. The fixed-point equalizer runs beside its floating-point model on the same ADC samples, and the difference of their outputs is measured by the mean absolute error (MAE), the root mean square error (RMSE) and the maximum magnitude error (MME), the three measures of its Notations. Its Section 1.2.1 (Specifics of Artificial Neural Networks) gives the rule we follow for the recursive paths: a part with feedback accumulates error when its words are too narrow, so it is kept wider than what it feeds.

==========  =====================  ===========================================================
word        width                  what it feeds
==========  =====================  ===========================================================
x           X_W = ADC_W + 3        the FIR, two bits below the ADC LSB
c(i)        COEF_W = 10, 8 frac    the FIR
y           OUT_W = 8              the detector, the timing detector, ZPS and the mark search
F           T plus 8 bits          T(m) = F >> (I_FRAC - P_FRAC), 20 fraction bits
P           20 fraction bits       the interpolator, which takes the top 5 as the phase
acc(i)      ACC_W = COEF_W + 14    c(i), the top COEF_W bits
==========  =====================  ===========================================================

The numbers on this page come from ``make eq-wordlength``, which runs outside CI and leaves its tables and the step traces in ``build/study/eq_wordlength``.

Output against the float model
------------------------------

The float model has the same structure, loops and decisions as the fixed-point mode, with unquantized arithmetic, the exact windowed-sinc interpolator and the unrounded MMSE coefficients. Both read the same 100 reads at 16 dB, which is close to the point where the chain into the detector and decoder reaches a sector failure rate of 1e-3 (see :doc:`eq_error_rate`). Each read starts from a fresh FIR with the 10-tap MMSE set of the channel, LMS off, with a random gate, a random phase and a period offset drawn within 0.2%, on the registers of :doc:`eq_error_rate`. We compare the N_BITS data samples of every read in which both modes find the same mark. Errors are given in LSB of an 8-bit output (LSB8, 1/80 of the detector's peak), so a 6-bit sample counts four.

COEF_W is a parameter of the model only. A narrower or wider set keeps its binary point two bits below the top, so FIR_SHIFT moves with it, and the MMSE set is scaled and rounded to it. The float model always uses the unrounded set.

The timing error is a sum of products of two output samples, so one bit less of OUT_W divides it by four. The runs at OUT_W 7 and 6 therefore lower every gain field of LOOP_GAIN by 2 and 4 to keep the loop gain of the default.

=====  ======  ==========  ==============  ==========  ===========  ==========
OUT_W  COEF_W  LOOP_GAIN   reads compared  MAE (LSB8)  RMSE (LSB8)  MME (LSB8)
=====  ======  ==========  ==============  ==========  ===========  ==========
8      10      0x0B070A08  100             0.532       0.706        7.77
7      10      0x09050806  99              0.705       0.895        8.02
6      10      0x07030604  100             1.145       1.390        10.31
8      8       0x0B070A08  100             0.643       0.836        11.81
7      8       0x09050806  100             0.784       0.997        8.39
6      8       0x07030604  100             1.190       1.455        9.53
=====  ======  ==========  ==============  ==========  ===========  ==========

At the default the fixed-point output is 0.53 LSB from the float model on average. Rounding y alone would give 0.25 LSB, so about half of the difference is the interpolator table (9-bit weights at 32 phases against the exact weights at the exact fraction) and the small difference between the two loops' positions, which the float model computes without floors. The largest differences (8 to 12 LSB) come from the loop positions, because a sample on a steep edge moves a lot for a small change of phase. OUT_W 7 adds 0.17 LSB of MAE and OUT_W 6 adds 0.6 LSB. Rounding y alone to 7 or 6 bits would give 0.5 or 1.0 LSB8, so at these widths the rounding of the output takes over from the other sources. A COEF_W of 8 adds 0.11 LSB at OUT_W 8 and much less at the narrower outputs. One read at OUT_W 7 found its mark one sample apart in the two modes and is left out of that row.

Recursive paths
---------------

The loop integrator adds (u 2^8) >> KI_TRK every beat, in units of 2^-28 (I_FRAC). Its output T keeps 20 fraction bits. An integrator no wider than T would floor every step smaller than 2^8 of these units, that is every beat with an absolute u below 2^KI_TRK, and the floor would turn each small negative step into a whole LSB. In the default step runs below, 86% to 92% of the DATA beats have such a small timing error, so a 20-bit integrator would lose almost the whole integral path and leave a period error that the proportional path must carry as a standing phase error. The eight extra bits keep every step down to an absolute u of 8.

The position P holds 20 fraction bits, and the interpolator uses 5. P adds 8 T(m) and the proportional correction every beat, so an error of one LSB in its step grows by one LSB a beat. At 20 bits that is 2^-20 samples a beat, or 0.005 samples over the 4,800 beats of a read. The proportional step (u 2^8) >> KP_TRK is 2u units at KP_TRK = 7, so a narrower P would also floor small corrections away.

The LMS accumulators keep 14 bits below the coefficient, so a step of (G 2^4) >> LMS_MU at LMS_MU = 8 moves them by G / 16 of 2^-14 and many small steps add up to a coefficient LSB. The runs on this page have LMS off, so this width was not measured.

Timing loop at D_T
------------------

The loop's step response is measured in the model on a read at 40 dB with the registers of :doc:`eq_error_rate`. At DATA beat 400 the ADC's sampling time jumps by 0.25 bit (phase step), or its period changes by 0.1% (rate step). The phase error of beat m is the sampling time of its first sample less 8m bits, relative to its mean over the 64 beats before the step, and it is followed for 2,048 beats. A response has settled once it stays within 10% of the phase step (0.025 bit), or within 10% of its own peak for the rate step. The last column gives the share of beats whose integral step is below one LSB of T.

==========  ===================  =====  ==========  =========  ===============  ===========================  =============  =================
LOOP_GAIN   gains                step   peak (bit)  overshoot  settled (beats)  RMS of last 512 beats (bit)  final T error  steps below T LSB
==========  ===================  =====  ==========  =========  ===============  ===========================  =============  =================
0x0B070A08  KP_TRK 7, KI_TRK 11  phase  0.253       0.87       1,780            0.0106                       -9.5e-07       92%
0x0B070A08  KP_TRK 7, KI_TRK 11  rate   0.381       -          1,340            0.0140                       -1.9e-05       86%
0x0B060A08  KP_TRK 6             phase  9.215       36.9       never            7.70                         -5.9e-04       25%
0x0B060A08  KP_TRK 6             rate   22.168      -          never            19.5                         -1.3e-03       25%
0x0B080A08  KP_TRK 8             phase  0.252       0.30       368              0.0077                       -1.9e-06       97%
0x0B080A08  KP_TRK 8             rate   1.426       -          never            0.997                        -2.5e-06       79%
0x0C070A08  KI_TRK 12            phase  0.259       0.73       1,968            0.0132                       -2.9e-06       97%
0x0C070A08  KI_TRK 12            rate   0.335       -          never            0.0303                       -1.3e-04       92%
==========  ===================  =====  ==========  =========  ===============  ===========================  =============  =================

With the default gains the loop is stable at D_T = 32. The phase step rings with a period of about 130 beats and an overshoot of 87% and falls into the 0.025-bit band after 1,780 beats, and the rate step peaks at 0.38 bit and settles after 1,340 beats with T within 2e-5 of the new period. The margin is one gain step. KP_TRK = 6 doubles the proportional gain and the loop oscillates and slips (the phase error grows to many bits). KP_TRK = 8 damps the phase step much better, but it lets the rate step of 0.1% run past half a bit, and the loop slips by one bit. KI_TRK = 12 halves the integral gain and the rate step has not settled after 2,048 beats. These runs are at 40 dB with clean decisions, where the timing detector has its largest gain. At the operating point the decision errors lower that gain and damp the loop further.

What was run
------------

``make eq-wordlength`` was run with two threads in place of the default of six (``python3 scripts/eq_wordlength.py --threads 2``). The first run took 467 s on a heavily loaded host. The script then gained the last column of the step table and was run again, with the width runs taken from its cache and the step runs made anew. Runs of the full chain through the detector and decoder at other word lengths, other LMS_FRAC or I_FRAC values (which are constants of the fixed-point mode) and runs with LMS on were not made.
