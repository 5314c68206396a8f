Equalizer error rate
====================

The fixed-point mode of the equalizer model, which the RTL testbenches compare with the RTL bit for bit, must stay within 0.2 dB of its floating-point model at a sector failure rate of 1e-3, with each followed by the detector's and the decoder's fixed-point models, and no read of an error-rate point at or above the 1e-3 point may miss its mark. Both are measured with 20,000 reads a point. ``make eq-fer`` measures them, together with an ideal front end (known timing, float MMSE FIR) that gives the loss of the two equalizers, and the same three chains at PW50/T = 2.4. It runs outside CI and leaves its tables and a log in ``build/study/eq_fer``.

=====================================================  =====================  =================================
figure                                                 PW50/T = 2.0           target
=====================================================  =====================  =================================
fixed-point equalizer, SNR at FER 1e-3                 16.022 dB
floating-point equalizer, SNR at FER 1e-3              16.010 dB
ideal front end, SNR at FER 1e-3                       15.652 dB or lower
gap, fixed less float                                  0.011 dB               at most 0.2 dB
loss to the ideal front end, fixed and float           0.370 and 0.358 dB     reported
sync misses at and above the fixed chain's 1e-3 point  0 in 20,000 reads      none in 20,000 reads a point
tentative BER at 16.1 dB, FDTS/DF and Viterbi          5.5% and 2.4%          reported
=====================================================  =====================  =================================

Every point at PW50/T = 2.0 has the 20,000 reads of the target, so the gap and the lock are measured at the target's size there. The gap of 0.011 dB is far inside the 0.2 dB limit. No read of the 120,000 at PW50/T = 2.0 missed its mark. The ideal front end had no failure at 15.7 dB, so its crossing counts one failure there and is an upper bound, and the two losses are lower bounds. At PW50/T = 2.4 the run has 2,000 reads a point, not 20,000, and the fixed chain does not cross 1e-3 there, because marks at the wrong bit hold its FER near 2e-3 (see below).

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

Each read starts from a fresh FIR loaded with the 10-tap MMSE set of the channel at the point's SNR, with LMS off. The registers hold their reset values (LOOP_GAIN = 0x0B070A08, ZPS = 0x00000610, MODE = 0x00400048 and SYNC_THRESH = 1,100), and the driver passes the first three explicitly. Read r of a point is built from stream r of seed 1, so the three chains see the same codewords, gates, offsets and noise at each SNR, and the comparison is paired. The first reads of a longer point are the reads of a shorter one.

The detector's tables are trained for each chain and SNR on that chain's own equalized samples. Eight further reads of random data on their own stream go through the chain, and those that lock at the right bit give the mean of each 5-bit pattern and a second-order noise predictor for each of the eight sets, which are quantized by the detector's own rules (K = 16 metric units per nat).

A read that misses its mark gives one beat of zero samples and fails. A read whose FDTS/DF decisions fit the written data better at a shift of one or two bits over the first 1,024 data bits has found its mark at the wrong bit, and one that does so only over the last 1,024 bits has slipped. Both are passed on to the detector like any other read. A sector fails when the decoder has not converged at its limit of 20 iterations or when any information symbol differs from the one sent. The tentative bit error rates of FDTS/DF (the equalizer's own decisions) and of a 4-state Viterbi detector on the target (1, 2, 1) are counted on the same equalized samples of the reads that locked at the right bit, beside the bit error rate of the detector's hard decisions.

The SNR at a FER of 1e-3 is found by linear interpolation of log10(FER) against SNR, between the last point at or above 1e-3 and the next point. A point without failures counts as one failure there, which places the crossing no lower than it is. Each chain starts from the two points that bracketed 1e-3 in an earlier run of 1,500 reads a point and adds points 0.1 dB apart until 1e-3 is bracketed. Runs are cached under ``build/study/cache``, keyed on the digest of the driver binary, the code table and the arguments, so a changed model never reuses an old record. ``--no-build`` takes the driver already in the build folder, so that a run can resume on its cached points after a change to the model sources.

The driver is ``brd_eq_study`` (``dv/model/eq_study.c``).

Curves at PW50/T = 2.0
----------------------

=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
chain  SNR (dB)  reads  failures  FER       misses  wrong bit  slips  FDTS/DF BER  Viterbi BER  detector BER  iterations
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
fixed  16.00     20000  25        1.25e-03  0       7          0      5.688e-02    2.615e-02    2.339e-02     3.16
fixed  16.10     20000  9         4.50e-04  0       7          0      5.461e-02    2.444e-02    2.212e-02     2.80
float  16.00     20000  23        1.15e-03  0       5          0      5.680e-02    2.609e-02    2.341e-02     3.18
float  16.10     20000  6         3.00e-04  0       5          0      5.454e-02    2.437e-02    2.203e-02     2.77
ideal  15.60     20000  532       2.66e-02  0       0          0      5.938e-02    2.883e-02    2.474e-02     4.59
ideal  15.70     20000  0         0.00e+00  0       0          0      5.711e-02    2.701e-02    2.275e-02     3.11
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========

The waterfall is steep. The ideal front end goes from 532 failures at 15.6 dB to none at 15.7 dB, and both equalizers fall by a factor of three to four from 16.0 to 16.1 dB. At 16.0 dB the fixed chain fails on 25 reads and the float chain on 23, so the two curves lie within a few hundredths of a dB of each other, as at 1,500 reads a point. The quantization of the equalizer costs less than this run can resolve (see :doc:`eq_wordlength`).

Marks at the wrong bit are most of what is left at the crossing. The fixed chain found the mark one bit off in 7 reads at each of 16.0 and 16.1 dB, and the float chain in 5 at each, so they do not fall with the SNR over this step. Such a read hands the decoder every bit one place off and cannot decode. At 16.1 dB they are 7 of the 9 failures of the fixed chain and 5 of the 6 of the float chain. Their rate of about 3.5e-4 is a floor at a third of the 1e-3 target. It leaves the crossing at PW50/T = 2.0 in place, but it would set the FER of the equalizers at higher SNR. The ideal front end has known timing and never finds a wrong bit. No read slipped.

FDTS/DF of depth 2 decides 5.5% to 5.7% of the bits wrongly near the crossing, more than twice the 2.4% to 2.6% of a 4-state Viterbi detector on the same samples, because its window of three samples sees only part of the target's distance. These are the decisions that drive the timing loop in DATA. The detector ahead of the decoder errs on 2.2% to 2.3% of the bits.

Curves at PW50/T = 2.4
----------------------

=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
chain  SNR (dB)  reads  failures  FER       misses  wrong bit  slips  FDTS/DF BER  Viterbi BER  detector BER  iterations
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========
fixed  17.70     2000   47        2.35e-02  0       5          0      5.635e-02    2.536e-02    2.538e-02     4.21
fixed  17.80     2000   7         3.50e-03  0       5          0      5.413e-02    2.370e-02    2.407e-02     3.26
fixed  17.90     2000   4         2.00e-03  0       4          0      5.183e-02    2.209e-02    2.283e-02     2.88
fixed  18.00     2000   5         2.50e-03  0       5          0      4.978e-02    2.055e-02    2.144e-02     2.52
fixed  18.10     2000   4         2.00e-03  0       4          0      4.779e-02    1.913e-02    1.979e-02     2.15
fixed  18.20     2000   4         2.00e-03  0       4          0      4.567e-02    1.778e-02    1.868e-02     2.07
float  17.70     2000   51        2.55e-02  0       3          0      5.625e-02    2.527e-02    2.548e-02     4.31
float  17.80     2000   5         2.50e-03  0       3          0      5.402e-02    2.360e-02    2.398e-02     3.23
float  17.90     2000   1         5.00e-04  0       1          0      5.173e-02    2.200e-02    2.266e-02     2.81
ideal  17.50     2000   72        3.60e-02  0       0          0      5.626e-02    2.574e-02    2.555e-02     4.67
ideal  17.60     2000   1         5.00e-04  0       0          0      5.399e-02    2.405e-02    2.398e-02     3.25
=====  ========  =====  ========  ========  ======  =========  =====  ===========  ===========  ============  ==========

These points have 2,000 reads each, a tenth of the target's count, so a point below 1e-3 rests on one or two failures. The ideal front end crosses at 17.584 dB and the float chain at 17.857 dB. The fixed chain fails on 4 or 5 reads of every point from 17.9 to 18.2 dB, and every one of those failures is a mark at the wrong bit, so its FER stays near 2e-3 and does not cross 1e-3 within the four points that the script adds. The float chain found the wrong bit in 3 reads at 17.7 and 17.8 dB and in 1 at 17.9 dB. The default registers were chosen on the channel of PW50/T = 2.0, and on the wider pulse the mark search picks a neighbouring bit in about 0.2% of the fixed chain's reads. No read missed its mark or slipped. The wider pulse costs the ideal front end about 1.9 dB, and the float equalizer loses 0.27 dB to it.

What was run
------------

The figures on this page come from ``make eq-fer`` at its defaults, run as ``python3 scripts/eq_fer.py`` on four threads with a private build folder and without ``nice``. The host was shared with other jobs, with a load average between 8 and 60 on its 8 cores. The six points at PW50/T = 2.0 took 7,450 s (2,412 s and 1,443 s for the fixed chain, 875 s and 834 s for the float chain, 1,196 s and 690 s for the ideal front end), and no chain needed a point beyond its starting two. The run was then stopped as it started PW50/T = 2.4 and resumed with ``--no-build --wide-reads 2000``, which took the six points at PW50/T = 2.0 from the cache and ran the eleven points at PW50/T = 2.4 in 612 s. The script marks this run as short and exits with 1, because PW50/T = 2.4 has fewer than 20,000 reads a point.

The driver now runs 1.6, 1.5 and 2.5 times as fast on the fixed, float and ideal chains. Sixty reads at 16.0 dB (15.6 dB for the ideal front end), with the set-up of the detector's tables, took 7.5 s, 9.2 s and 7.1 s of CPU time on one thread, against 12.3 s, 13.4 s and 17.5 s before, and the twelve points of the comparison below took 453 s against 830 s. The channel gave most of that. It now forms each ADC sample from a table of the transition step, a cubic piece for each 1/128 of a bit, whose sum lies within about 2e-9 LSB of the exact sum of arctangents. Where the value lies within 1e-4 LSB of a rounding step, the exact sum decides, so every ADC sample is the one the exact sum gives. It also walks a list of the transitions in place of every bit in reach, the detector model filters once for each of its eight sets rather than for each of the 32 patterns, and the ideal front end draws the noise of the ADC samples that it does not use without forming them.

These changes leave every count the same. Twelve points (each chain at two SNRs at PW50/T = 2.0 and 2.4, 300 reads each, seed 1) gave identical records before and after them. The ADC samples and written bits of 200 reads of the channel (PW50/T from 1.5 to 3.0, SNR from 10 to 30 dB, T from 0.9375 to 1.0625, with timing steps and short reads), the ideal samples of 40 of them and the MMSE sets of 8 were identical as well. The one exception is the samples of a read with a timing step that are taken more than 64 bits past the last written bit, which read beyond the bits before and now hold the level of the last bit. The model self-tests passed, the study drivers of the detector and the decoder gave identical records at 60 and 200 sectors, and the testbench lines ``brd_eq_chain_tb`` 1, ``brd_eq_top_tb`` 1 random and 5 offsets, ``brd_det_top_tb`` 1 random, ``brd_det_chain_tb`` 1 and the top-level ``converge`` 1 and ``mixed`` 5 passed with the changed model.

An earlier run at 1,500 reads a point (500 at PW50/T = 2.4) gave crossings of 16.063 dB for both equalizers and 15.689 dB for the ideal front end. Its reads are the first 1,500 of each point above.

Not run:

* PW50/T = 2.4 at the 20,000 reads a point of the target, and a crossing of the fixed chain there.
* runs with LMS on, with other N_TAPS, ADC_W or OUT_W, or with the reset coefficients in place of the MMSE set of each SNR.
* runs of the RTL. Its testbenches compare it with the fixed-point mode, and these runs do not repeat that.

