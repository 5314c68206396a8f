Equalizer error rate
====================

The fixed-point mode of the equalizer model, which the RTL testbenches compare with the RTL bit for bit, must stay within 0.2 dB of its floating-point model at a sector failure rate of 1e-3, with each followed by the detector's and the decoder's fixed-point models, and no read of an error-rate point at or above the 1e-3 point may miss its mark. ``make eq-fer`` measures both, together with an ideal front end (known timing, float MMSE FIR) that gives the loss of the two equalizers, and the same three chains at PW50/T = 2.4. It runs outside CI and leaves its tables and a log in ``build/study/eq_fer``.

=====================================================  ==================  =================================
figure                                                 PW50/T = 2.0        target
=====================================================  ==================  =================================
fixed-point equalizer, SNR at FER 1e-3                 16.063 dB
floating-point equalizer, SNR at FER 1e-3              16.063 dB
ideal front end, SNR at FER 1e-3                       15.689 dB
gap, fixed less float                                  0.000 dB            at most 0.2 dB
loss to the ideal front end, fixed and float           0.374 dB            reported
sync misses at and above the fixed chain's 1e-3 point  0 in 1,500 reads    none in 20,000 reads a point
=====================================================  ==================  =================================

These figures come from 1,500 reads a point, not the 20,000 of the target, so they are not the target's figures. Each crossing of the equalizers rests on three failures at 16.0 dB and one or none at 16.1 dB, and one failure more or less moves it by a few hundredths of a dB. The equalizer loses 0.37 dB to an ideal front end, and its floating-point model loses the same.

Chains
------

All three chains read the same codewords through the same channel and feed the same detector and decoder models:

=====  ==============================================================================
chain  front end
=====  ==============================================================================
fixed  the equalizer's fixed-point mode, bit-exact to the RTL
float  the equalizer's floating-point mode: the same structure, loops, delays and decisions, with unquantized arithmetic, the exact interpolator and unrounded angles
ideal  ADC samples at the bit centres with known timing, and the float MMSE FIR of the same channel
=====  ==============================================================================

The detector takes integer samples, so the outputs of the float and ideal chains are rounded to the nearest integer and limited to OUT_W bits on the way in. The detector is the fixed-point windowed detector and the decoder the fixed-point model, both at their shipped configurations, as in :doc:`det_error_rate`.

Set-up
------

A sector is a random codeword of the default code. Its 8,208 information symbols are encoded systematically, and bit i of symbol m is written as data bit 4m + i, which gives the N_BITS = 36,480 data bits of a read. The read is written in the default read format (a preamble of 2,048 bits, the 32-bit mark and a tail of 64 random bits) and read back through the continuous-time channel of the equalizer model page: an arctangent transition of PW50/T = 2.0, transition jitter carrying half of the noise power and white noise, with the SNR defined there. The read gate opens at a random bit of the first 256 preamble bits, the phase is uniform over a bit, and the ADC period differs from FREQ_INIT (1.0) by an offset drawn uniformly within +/-0.2%.

Each read starts from a fresh FIR loaded with the 10-tap MMSE set of the channel at the point's SNR, with LMS off. The registers hold their reset values (LOOP_GAIN = 0x0B070A08, ZPS = 0x00000610, MODE = 0x00400048 and SYNC_THRESH = 1,100), and the driver passes the first three explicitly. Read r of a point is built from stream r of seed 1, so the three chains see the same codewords, gates, offsets and noise at each SNR, and the comparison is paired.

The detector's tables are trained for each chain and SNR on that chain's own equalized samples. Eight further reads of random data on their own stream go through the chain, and those that lock at the right bit give the mean of each 5-bit pattern and a second-order noise predictor for each of the eight sets, which are quantized by the detector's own rules (K = 16 metric units per nat).

A read that misses its mark gives one beat of zero samples and fails. A read whose FDTS/DF decisions fit the written data better at a shift of one or two bits over the first 1,024 data bits has found its mark at the wrong bit, and one that does so only over the last 1,024 bits has slipped. Both are passed on to the detector like any other read. A sector fails when the decoder has not converged at its limit of 20 iterations or when any information symbol differs from the one sent. The tentative bit error rates of FDTS/DF (the equalizer's own decisions) and of a 4-state Viterbi detector on the target (1, 2, 1) are counted on the same equalized samples of the reads that locked at the right bit, beside the bit error rate of the detector's hard decisions.

The SNR at a FER of 1e-3 is found by linear interpolation of log10(FER) against SNR, between the last point at or above 1e-3 and the next point. A point without failures counts as one failure there, which places the crossing no lower than it is. Each chain starts from a grid of points 0.1 dB apart and adds points until 1e-3 is bracketed. Runs are cached under ``build/study/cache``, keyed on the driver, the code table and the arguments.

The driver is ``brd_eq_study`` (``dv/model/eq_study.c``).

Curves at PW50/T = 2.0
----------------------

=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
chain  SNR (dB)  reads  failures  FER       misses  wrong bit  slips  FDTS/DF BER  Viterbi BER  detector BER  iterations
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
fixed  15.90     1500   30        2.00e-02  0       1          0      5.920e-02    2.803e-02    2.496e-02     4.22
fixed  16.00     1500   3         2.00e-03  0       1          0      5.693e-02    2.623e-02    2.346e-02     3.19
fixed  16.10     1500   1         6.67e-04  0       1          0      5.467e-02    2.450e-02    2.219e-02     2.82
float  15.90     1500   52        3.47e-02  0       0          0      5.912e-02    2.797e-02    2.525e-02     4.68
float  16.00     1500   3         2.00e-03  0       0          0      5.682e-02    2.616e-02    2.348e-02     3.21
float  16.10     1500   0         0.00e+00  0       0          0      5.458e-02    2.443e-02    2.211e-02     2.77
ideal  15.60     1500   39        2.60e-02  0       0          0      5.941e-02    2.887e-02    2.476e-02     4.63
ideal  15.70     1500   0         0.00e+00  0       0          0      5.713e-02    2.708e-02    2.279e-02     3.13
ideal  15.80     1500   0         0.00e+00  0       0          0      5.490e-02    2.535e-02    2.125e-02     2.66
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========

The waterfall is steep, as in :doc:`det_error_rate`. The FER of the fixed chain falls by a decade from 15.9 to 16.0 dB, and the ideal front end goes from 39 failures at 15.6 dB to none at 15.7 dB. Both equalizers fail on three reads at 16.0 dB. At 15.9 dB the float chain fails on 52 reads and the fixed chain on 30, which on the slope of the curves there is about 0.02 dB in favour of the fixed chain. So the gap is within a few hundredths of a dB of zero, far inside the 0.2 dB limit, and the quantization of the equalizer costs less than this run can resolve (see :doc:`eq_wordlength`).

No read of any point missed its mark. Marks at the wrong bit are rarer than the failures but not absent. The fixed chain found the mark one bit off in one read at each of 15.9, 16.0 and 16.1 dB. Such a read hands the decoder every bit one place off and cannot decode, so it accounts for one of the three failures at 16.0 dB and for the only failure at 16.1 dB. The float chain found every mark at the right bit. None of the reads slipped. A longer run of the fixed chain alone at 16.1 dB, 5,000 reads of the same stream (the first 1,500 are the reads above), had no miss and two failures, and both of its reads found the mark at the wrong bit. So at 16.1 dB the marks at the wrong bit (about 4e-4) are all that is left of the sector failures, and the lock is not yet clean at the level of the 1e-3 target. Runs at the target's size are needed to tell whether they are a floor.

FDTS/DF of depth 2 decides 5.5% to 5.9% of the bits wrongly near the crossing, more than twice the 2.5% to 2.6% of a 4-state Viterbi detector on the same samples, because its window of three samples sees only part of the target's distance. These are the decisions that drive the timing loop in DATA. The detector ahead of the decoder errs on 2.2% to 2.3% of the bits at the crossings, close to the 2.37% at which its own chain crosses on the detector's channel in :doc:`det_error_rate`.

The operating point of the chain lies near 16 dB on this channel. The equalizer model page estimates it at 13.7 dB from the output SNR of the ideal front end, which these runs show to be about 2.3 dB low.

Curves at PW50/T = 2.4
----------------------

=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
chain  SNR (dB)  reads  failures  FER       misses  wrong bit  slips  FDTS/DF BER  Viterbi BER  detector BER  iterations
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
fixed  17.70     500    9         1.80e-02  0       0          0      5.632e-02    2.535e-02    2.538e-02     4.07
fixed  17.80     500    0         0.00e+00  0       0          0      5.408e-02    2.366e-02    2.403e-02     3.19
fixed  17.90     500    0         0.00e+00  0       0          0      5.183e-02    2.209e-02    2.280e-02     2.87
float  17.70     500    8         1.60e-02  0       0          0      5.626e-02    2.525e-02    2.547e-02     4.13
float  17.80     500    0         0.00e+00  0       0          0      5.396e-02    2.357e-02    2.393e-02     3.18
ideal  17.50     500    20        4.00e-02  0       0          0      5.616e-02    2.584e-02    2.569e-02     4.71
ideal  17.60     500    0         0.00e+00  0       0          0      5.386e-02    2.411e-02    2.411e-02     3.27
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========

At PW50/T = 2.4 each point has 500 reads, so a point without failures only says that the rate is below 1/500, and the crossings are given as the two points that bracket 1e-3. Both equalizers cross between 17.7 and 17.8 dB, with 9 and 8 failures at 17.7 dB and none at 17.8 dB, and the ideal front end crosses between 17.5 and 17.6 dB. So the wider pulse costs about 1.7 dB, and the loss of the equalizers to the ideal front end is between 0.1 and 0.3 dB. No read missed its mark, found it at the wrong bit or slipped. The tentative decisions keep the same order as at PW50/T = 2.0, with FDTS/DF at 5.4% to 5.6% and the Viterbi detector at 2.4% to 2.5%.

What was run
------------

The figures on this page come from ``make eq-fer`` with fewer reads, run on six threads of a shared and heavily loaded host. The points at 16.0 and 16.1 dB and those of the ideal front end were first run on their own (``nice python3 scripts/eq_fer.py --reads 1500 --fixed-snr 16.0 16.1 --float-snr 16.0 16.1 --ideal-snr 15.7 15.8 --wide-chains``, 2,040 s, the ideal chain adding 15.6 dB itself). A second run with the script's default grids (``--reads 1500 --wide-reads 500 --extra-points 3``) repeated them after a change elsewhere in the model had renewed the driver, gave the same counts, and added the points at 15.9 dB and the fixed chain at PW50/T = 2.4. At 500 reads a point a point without failures cannot show a rate below 1e-3, so that run kept adding points between 17.7 and 17.8 dB and was stopped. The script now reports the two points that bracket 1e-3 in that case. The float and ideal points at PW50/T = 2.4 were then run with the same driver and arguments directly (``brd_eq_study --task fer --pw50 2.40 --sectors 500`` with the registers above), because a third run of the script would have repeated every point on a renewed driver.

The longer run at 16.1 dB was made with the driver directly (``brd_eq_study --task fer --chain fixed --pw50 2.00 --snr 16.1 --sectors 5000`` with the registers above, six threads).

Not run:

* the 20,000 reads a point of the target. At about 0.4 s of one thread a read, a point of 20,000 reads takes some 25 minutes on six free threads, and a curve of three chains at two PW50 values some seven hours. The gap, the loss and the lock at the 1e-3 point are therefore not measured to the target.
* runs with LMS on, with other N_TAPS, ADC_W or OUT_W, or with the reset coefficients in place of the MMSE set of each SNR.
* runs of the RTL. Its testbenches compare it with the fixed-point mode, and these runs do not repeat that.
