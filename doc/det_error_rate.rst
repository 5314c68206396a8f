Detector error rate
===================

The fixed-point windowed detector, which the RTL matches bit for bit, must stay within 0.2 dB of a floating-point full-sector max-log-MAP detector on the same trellis, with each detector followed by the decoder's fixed-point C model, at a sector failure rate of 1e-3 and 20,000 sectors a point. ``make det-fer`` measures it, together with the same chain with all eight predictor sets programmed alike, which shows what the pattern dependence gains. It runs outside CI and leaves its tables and a log in ``build/study/det_fer``.

=================================  ===============
chain                              SNR at FER 1e-3
=================================  ===============
float full-sector detector         9.634 dB
fixed-point windowed detector      9.644 dB
fixed-point, all eight sets alike  10.034 dB
gap, fixed less float              0.010 dB
gain of the pattern dependence     0.390 dB
=================================  ===============

The gap is far inside the 0.2 dB limit. These figures come from 4,000 sectors a point, not the 20,000 that the target asks for (see What was run), so each crossing rests on a few failures and is good to about 0.02 dB. Noise prediction that depends on the data pattern gains 0.39 dB over one predictor for all patterns.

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

With 4,000 sectors a point:

=====  ========  ========  ========  ==========  ============  ============
chain  SNR (dB)  failures  FER       iterations  detector SER  detector BER
=====  ========  ========  ========  ==========  ============  ============
fixed  9.60      32        8.00e-03  3.97        5.342e-02     2.441e-02
fixed  9.65      3         7.50e-04  3.43        5.177e-02     2.370e-02
fixed  9.68      0         0         3.24        5.081e-02     2.331e-02
float  9.60      18        4.50e-03  3.84        5.314e-02     2.425e-02
float  9.65      2         5.00e-04  3.36        5.149e-02     2.354e-02
float  9.68      0         0         3.18        5.051e-02     2.312e-02
alike  10.00     17        4.25e-03  3.86        5.256e-02     2.245e-02
alike  10.05     2         5.00e-04  3.40        5.099e-02     2.181e-02
alike  10.10     0         0         3.19        4.987e-02     2.140e-02
alike  10.15     0         0         2.99        4.835e-02     2.077e-02
=====  ========  ========  ========  ==========  ============  ============

The waterfall is very steep. The FER falls by about a decade every 0.05 dB, so the interpolation between 9.60 and 9.65 dB moves little even when a failure count is off by half. Doubling the upper count of the fixed chain would move its crossing up by 0.018 dB, and halving it would move it down by 0.010 dB. The crossings use the points at 9.60 and 9.65 dB (10.00 and 10.05 dB for the alike chain). The points with no failures only close the bracket. No sector converged to a wrong codeword.

The detector ahead of the decoder shows the same order. At 9.60 dB the fixed-point detector has 0.5% more symbol errors than the float detector, which is 0.01 dB on the slope of its SER (see :doc:`det_wordlength`), and the decoder turns that into 32 failures against 18 on the same sectors. The chain needs between 3 and 4 iterations on average near the crossing, well below the limit of 20.

The alike chain is trained on the pooled noise of all patterns, so its predictor and deviation fit none of them well. Runs of equal bits have no jitter and transitions have a lot, and one metric for both costs 0.39 dB at the decoder's output.

What was run
------------

``make det-fer`` was run once at 4,000 sectors a point (``python3 scripts/det_fer.py --sectors 4000`` with the fixed and float grids at 9.60, 9.65 and 9.68 dB). Its ten points took 1,000 s on the eight threads of a shared host whose load was well above its core count throughout. At that rate the 20,000 sectors a point of the target would take about 85 minutes, more than the hour we allow a study, so the target's count of sectors was not run. The script keeps 20,000 as its default, and a full run reuses nothing from the short one, because the sector count is part of every cache key.
