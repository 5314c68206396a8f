Detector word lengths
=====================

The detector has five word lengths that decide its loss against an exact detector:

========  =======  ==================================================================
name      default  meaning
========  =======  ==================================================================
SAMPLE_W  8        sample width, also the resolution of the channel model's samples
BM_SHIFT  12       right shift of the squared branch distance
BM_MAX    255      saturation of a branch metric, bias included
PM_W      12       path metric width, modulo arithmetic
A         32       acquisition length of each window, in bits
========  =======  ==================================================================

BM_SHIFT also sets the scale of the predictor coefficients. The training keeps K = 16 metric units per nat and scales each whitening filter by sqrt(K 2^(BM_SHIFT - 1)), so one step of BM_SHIFT changes the coefficients by a factor of 1.41. At the default the newest tap is about 15 to 20, so a smaller shift quantizes the filters more coarsely. This page gives the measurements behind the defaults. They come from ``make det-wordlength``, which runs outside CI and leaves its tables in ``build/study/det_wordlength``.

Method
------

Every choice is compared with the floating-point full-sector max-log-MAP detector of the C model, which has the same trellis but unquantized parameters, double precision metrics and no windows. Both read the same samples. The channel is the partial-response channel with transition jitter of the detector model page (jitter share 0.5), at an SNR of 9.8 dB. This is close to the point where the chain into the decoder reaches a sector failure rate of 1e-3 (see :doc:`det_error_rate`).

Each run takes 400 sectors of 36,480 random bits, which is 3,648,000 symbols. Sector s is drawn from stream s + 1 of seed 1, so every choice sees the same bits and the same noise, and the comparison is paired. The parameters are trained once per run from 2^18 separate known bits at the same SNR. The SAMPLE_W runs train and detect on samples quantized at their own width, since the channel model puts its peak at 5/8 of the sample range.

We turn each error rate into a loss in dB. The float detector also runs at 9.5 to 10.0 dB in steps of 0.1 dB, and the loss of a choice is 9.8 dB less the SNR at which the float detector has the same symbol (or bit) error rate, found by linear interpolation of log10 of the rate. A positive loss is a cost. Each choice varies one word length from the default and keeps the others.

Results
-------

The float detector gives these rates:

========  ==========  ==========
SNR (dB)  BER         SER
========  ==========  ==========
9.50      2.5796e-02  5.6736e-02
9.60      2.4350e-02  5.3349e-02
9.70      2.2948e-02  5.0099e-02
9.80      2.1609e-02  4.7003e-02
9.90      2.0297e-02  4.3975e-02
10.00     1.9047e-02  4.1115e-02
========  ==========  ==========

The SER falls by about 3% per 0.05 dB, so a loss of 0.01 dB shows as 0.6% more symbol errors. With 170,000 symbol errors a run and paired sectors, differences of that size are well above the noise.

At 9.8 dB:

===================  ==========  ==========  ===========  ================  ================
choice               BER         SER         SER / float  loss by SER (dB)  loss by BER (dB)
===================  ==========  ==========  ===========  ================  ================
float detector       2.1609e-02  4.7003e-02  1.0000       0                 0
default              2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
SAMPLE_W 6           2.1931e-02  4.7764e-02  1.0162       +0.025            +0.025
SAMPLE_W 7           2.1785e-02  4.7342e-02  1.0072       +0.011            +0.013
BM_SHIFT 10          2.3816e-02  5.1213e-02  1.0896       +0.135            +0.163
BM_SHIFT 11          2.2402e-02  4.8455e-02  1.0309       +0.048            +0.060
BM_SHIFT 13          2.1693e-02  4.7163e-02  1.0034       +0.005            +0.006
BM_MAX 127, PM_W 11  2.1823e-02  4.8010e-02  1.0214       +0.033            +0.016
BM_MAX 511, PM_W 13  2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
BM_MAX 511, PM_W 12  2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
PM_W 10              2.9964e-01  6.1975e-01  13.1851      off curve         off curve
PM_W 11              2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
PM_W 13              2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
A 8                  2.1680e-02  4.7587e-02  1.0124       +0.019            +0.005
A 16                 2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
A 24                 2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
A 48                 2.1678e-02  4.7581e-02  1.0123       +0.019            +0.005
===================  ==========  ==========  ===========  ================  ================

SAMPLE_W costs little. The noise deviation is about 15.8 LSB at SAMPLE_W = 8 and 4 LSB at SAMPLE_W = 6, so even 6-bit samples add only about 0.5% to the noise power. Six bits cost 0.006 dB of SER over eight. Seven bits came out slightly better than eight by SER and slightly worse by BER, which is within what a different rounding of the trained coefficients can move. By SER alone 6 bits would do on this channel, but through the decoder they cost more (see below). The default stays at 8.

BM_SHIFT is the word length that matters most. At the default the fixed-point detector is 0.019 dB from the float detector by SER, and most of that is the rounding of the predictor coefficients. BM_SHIFT = 11 doubles the loss and BM_SHIFT = 10 gives 0.14 dB, while BM_SHIFT = 13 brings the loss down to 0.005 dB. The larger shift makes the coefficients 1.41 times larger and widens the squarer input by one bit for the same BM_MAX (DMAX goes from 1,024 to 1,449). The default stays at 12, whose loss is well inside the error-rate budget (see :doc:`det_error_rate`). BM_SHIFT = 13 is the first change to make if that budget ever gets tight.

BM_MAX shows almost nothing. At 9.8 dB, BM_MAX = 511 gave the same bit and symbol error counts as 255, so the saturation at 255 decided nothing on these sectors, and at 9.6 dB it changed one symbol decision in 9,120,000. BM_MAX = 127 costs 0.014 dB of SER. The saturation still matters for a run of saturated samples (a thermal asperity), where many branch metrics reach BM_MAX, and that case is run bit-exact in the top-level tests.

PM_W has no effect as long as the modulo compare decides correctly. The bound of design review row D3 requires 2^(PM_W - 1) to exceed the largest difference between two candidates, which is 5 BM_MAX:

======  ========  ==========  ============
BM_MAX  5 BM_MAX  least PM_W  2^(PM_W - 1)
======  ========  ==========  ============
127     635       11          1024
255     1275      12          2048
511     2555      13          4096
======  ========  ==========  ============

PM_W = 12 is the least safe width at the default BM_MAX. PM_W = 11 and BM_MAX = 511 at PM_W = 12 both break the bound, and on these sectors they still gave exactly the default result, because the spread of the 16 state metrics stays far below 4 BM_MAX on noisy random data. On noisy random data the candidates never came close enough to half the range for the wrapped compare to misread them. The failure is rare but real. It needs a run of branch metrics near BM_MAX, as in an asperity, and it then lets the worse candidate survive. PM_W = 10 breaks on ordinary data and gives a SER of 0.62. We keep PM_W at the value the bound gives and never lower it by measurement.

A does not move any hard decision from 16 bits up. A = 16, 24, 32 and 48 give the same symbol errors to the last one, because the survivors of the 16-state trellis merge within a few symbols at this SNR. A = 8 adds 20 symbol errors to 173,577, and through the decoder it adds 3 failures to 11, so that is where the acquisition starts to cost. The default of 32 leaves a wide margin for lower SNR and for channels with longer noise memory, and A only sets the engine's overhead (E W / (W + A) bits a cycle).

Through the decoder
-------------------

Each choice was also run through the decoder's fixed-point model at the shipped configuration, on 1,000 sectors at 9.6 dB, where the chain fails about one sector in a hundred (see :doc:`det_error_rate`). The sectors are the first 1,000 of that page's point at 9.6 dB, with the training of each choice. A failure is a sector that has not converged after 20 iterations or holds a wrong information symbol.

===================  ========  ========  ==========
choice               failures  FER       iterations
===================  ========  ========  ==========
float detector       9         9.00e-03  3.882
default              11        1.10e-02  4.066
SAMPLE_W 6           18        1.80e-02  4.310
SAMPLE_W 7           11        1.10e-02  3.972
BM_SHIFT 10          350       3.50e-01  10.871
BM_SHIFT 11          27        2.70e-02  4.506
BM_SHIFT 13          10        1.00e-02  3.993
BM_MAX 127, PM_W 11  12        1.20e-02  4.303
BM_MAX 511, PM_W 13  11        1.10e-02  4.058
BM_MAX 511, PM_W 12  11        1.10e-02  4.058
PM_W 10              1000      1.00e+00  20.000
PM_W 11              11        1.10e-02  4.066
PM_W 13              11        1.10e-02  4.066
A 8                  14        1.40e-02  4.092
A 16                 11        1.10e-02  4.064
A 24                 11        1.10e-02  4.066
A 48                 11        1.10e-02  4.066
===================  ========  ========  ==========

The decoder sharpens the differences that the symbol error rate shows, because it also reads the reliabilities. SAMPLE_W = 6 costs 7 failures more than the default, which the SER alone puts at under 0.01 dB. BM_SHIFT = 11 more than doubles the failures and BM_SHIFT = 10 fails a third of the sectors. The choices that left the hard decisions alone (PM_W = 11 and 13, A = 24 and 48) give the same failures and iterations as the default, and BM_MAX = 511 and A = 16 change only a few iterations. With 11 failures at the default, one failure more or less is within the noise of 1,000 sectors, so these runs rank the choices but do not measure losses below about 0.02 dB.

What was run
------------

``make det-wordlength`` was run once, with ``--fer-sectors 1000`` in place of the default of 2,000 to fit the machine's time (``python3 scripts/det_wordlength.py --fer-sectors 1000``). It took 761 s on eight threads of a shared host, besides the detector runs at 9.8 dB, which took about 230 s and were taken from the cache. Every other figure on this page is from that run.
