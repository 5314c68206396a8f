Detector error rate
===================

The fixed-point windowed detector, which the RTL matches bit for bit, must stay within 0.2 dB of a floating-point full-sector max-log-MAP detector on the same trellis, with each detector followed by the decoder's fixed-point C model, at a sector failure rate of 1e-3 and 20,000 sectors a point. ``make det-fer`` measures it, together with the same chain with all eight predictor sets programmed alike, which shows what the pattern dependence gains. It runs outside CI and leaves its tables and a log in ``build/study/det_fer``.

=================================  ===============
chain                              SNR at FER 1e-3
=================================  ===============
float full-sector detector         9.642 dB
fixed-point windowed detector      9.654 dB
fixed-point, all eight sets alike  10.035 dB
gap, fixed less float              0.012 dB
gain of the pattern dependence     0.381 dB
=================================  ===============

The gap is far inside the 0.2 dB limit. These figures come from 20,000 sectors a point, so each crossing rests on 11 to 23 failures at its upper point. Noise prediction that depends on the data pattern gains 0.38 dB over one predictor for all patterns.

Chains
------

All three chains read the same samples and feed the same decoder:

=====  ==========================================================================
chain  detector
=====  ==========================================================================
fixed  fixed-point windowed detector at the shipped word lengths, register-exact
float  floating-point max-log-MAP over the whole sector, unquantized parameters
alike  the fixed chain with one pooled predictor for all eight sets and no biases
=====  ==========================================================================

The float detector forms its reliabilities from exact metric differences and then applies the fixed-point output rule, R = min(63, floor((GAIN K d + r) / 2^GAIN_SHIFT)) for a difference of d nats, so both chains hand the decoder 6-bit reliabilities on the same scale of 2 units per nat. The gap therefore holds the quantized parameters, the modulo metrics and the windows, and nothing of the output format.

The shipped word lengths are W = 192, A = 32, SAMPLE_W = 8, BM_SHIFT = 12, BM_MAX = 255 and PM_W = 12. The decoder is the fixed-point model at the shipped configuration: the default code (Z = 304, 30 block columns, 9,120 symbols), n_m = 6, W_m = 6, W_app = 8, offset 0, an iteration limit of 20 and no retry.

Set-up
------

A sector is a random codeword. Its 8,208 random information symbols are encoded systematically, and bit i of symbol m is written as bit 4m + i, so the 9,120 symbols make 36,480 written bits. The bits go through the partial-response channel with transition jitter of the detector model page, with half the noise power in jitter. The SNR is the one defined there, the energy of the target response to one bit over the noise power per sample.

Sector s of a point is built from stream s + 1 of seed 1, so all three chains see the same codewords and the same noise at each SNR, and the comparison is paired. The parameters are trained once per SNR and chain from 2^18 separate known bits on their own stream, with second-order predictors and K = 16 metric units per nat. The fixed and float chains share one training, and the alike chain pools the noise of all sets.

A sector fails when the decoder has not converged at the limit or when any information symbol differs from the one sent. The failure rate (FER) is failures over the sectors of the point, and the iterations are averaged over all sectors. The SNR at a FER of 1e-3 is found by linear interpolation of log10(FER) against SNR, between the last point at or above 1e-3 and the next point. Each chain starts from its own grid of three points and adds points 0.05 dB apart until both sides of 1e-3 hold a point with failures. Runs are cached under ``build/study/cache``, keyed on the driver, the code table and the arguments.

The driver is ``brd_det_study`` (``dv/model/det_study.c``). It runs the sectors of a point on as many threads as ``nproc`` reports, and it also prints the symbol and bit error rates of the detector ahead of the decoder.

Curves
------

With 20,000 sectors a point:

=====  ========  ========  ========  ==========  ============  ============
chain  SNR (dB)  failures  FER       iterations  detector SER  detector BER
=====  ========  ========  ========  ==========  ============  ============
fixed  9.60      171       8.55e-03  3.99        5.336e-02     2.438e-02
fixed  9.65      23        1.15e-03  3.43        5.171e-02     2.367e-02
fixed  9.70      4         2.00e-04  3.14        5.011e-02     2.299e-02
float  9.60      137       6.85e-03  3.87        5.308e-02     2.421e-02
float  9.65      14        7.00e-04  3.36        5.144e-02     2.351e-02
alike  10.00     78        3.90e-03  3.86        5.256e-02     2.245e-02
alike  10.05     11        5.50e-04  3.40        5.098e-02     2.180e-02
=====  ========  ========  ========  ==========  ============  ============

The waterfall is very steep. The FER falls by about a decade every 0.05 dB, so an interpolation between two points 0.05 dB apart moves little even when a failure count is off by half. The fixed chain crosses between 9.65 and 9.70 dB, the float chain between 9.60 and 9.65 dB and the alike chain between 10.00 and 10.05 dB. The run with 4,000 sectors a point described below gave 9.644, 9.634 and 10.034 dB, within 0.01 dB of these.

The detector ahead of the decoder shows the same order. At 9.60 dB the fixed-point detector has 0.5% more symbol errors than the float detector, which is 0.01 dB on the slope of its SER (see :doc:`det_wordlength`), and the decoder turns that into 171 failures against 137 on the same sectors. The chain needs between 3 and 4 iterations on average near the crossing, well below the limit of 20.

The alike chain is trained on the pooled noise of all patterns, so its predictor and deviation fit none of them well. Runs of equal bits have no jitter and transitions have a lot, and one metric for both costs 0.38 dB at the decoder's output.

What was run
------------

The figures above come from one run of the script at the target's 20,000 sectors a point, with the grids started next to the crossings (``python3 scripts/det_fer.py --sectors 20000 --fixed-snr 9.6 9.65 --float-snr 9.6 9.65 --alike-snr 10.0 10.05``), which is ``make det-fer`` with a shorter starting grid. The fixed chain added its point at 9.70 dB itself. Its seven points took 1,340 s on eight threads. An earlier run at 4,000 sectors a point (``--sectors 4000``, fixed and float grids at 9.60, 9.65 and 9.68 dB) took 1,000 s for ten points on a heavily loaded host and gave the crossings quoted under Curves.
