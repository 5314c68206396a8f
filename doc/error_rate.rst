Error rate
==========

The fixed-point decoder, which the RTL matches bit for bit, must stay within 0.2 dB of a floating-point EMS decoder with full 16-entry lists at a sector failure rate of 1e-3. Both are the modes of the C reference model. ``make fer`` measured every figure on this page. It runs outside CI, took about an hour on seven threads of a shared host, and leaves its tables and a log in ``build/study/fer``.

=====================  =====================
decoder                FER 1e-3 at Eb/N0
=====================  =====================
float, full lists      4.342 dB
fixed, n_m 6, W_m 6    4.353 dB
gap                    0.011 dB
=====================  =====================

The gap is well inside the 0.2 dB limit. Each crossing is good to about 0.004 dB, one standard deviation of the failure counts.

Set-up
------

The channel is the BPSK over AWGN channel of :doc:`algorithm`, with QSCALE = 2 for the fixed-point decoder. The float decoder takes the reliabilities before quantization. Both decode the default code (Z = 304, 30 block columns) with an iteration limit of 20 and no retry. The fixed-point decoder runs at n_m = 6, W_m = 6 and W_app = 8 with offset 0. The float decoder keeps all 15 deviations, saturates nothing, and uses the same schedule, stop rule and check-node rule.

Sector s of a point is built from stream s + 1 of seed 1, so both decoders see the same noisy sectors at each Eb/N0, and the comparison is paired. A sector fails when it has not converged at the limit or when any information symbol differs from the one sent. No run showed a sector that converged to a wrong codeword. The failure rate (FER) is failures over 20,000 sectors, and the iterations are averaged over all sectors of a point.

The Eb/N0 at a FER of 1e-3 is found by linear interpolation of log10(FER) against Eb/N0, between the last point at or above 1e-3 and the next point. ``make fer`` starts from 4.30, 4.35 and 4.40 dB and adds points 0.05 dB apart until both sides of 1e-3 hold a point with failures. Runs are cached under ``build/study/cache``, keyed on the driver, the code table and the arguments, so repeating the target only runs what changed.

Fill offset
-----------

The offset is chosen first, with the fixed-point decoder on 2,000 sectors at two points on the waterfall:

======  ==============  ==============  =====================  =====================
offset  FER at 4.25 dB  FER at 4.30 dB  iterations at 4.25 dB  iterations at 4.30 dB
======  ==============  ==============  =====================  =====================
0       6.20e-02        1.50e-02        5.47                   4.03
1       8.20e-02        1.40e-02        5.71                   4.08
2       8.45e-02        1.65e-02        5.79                   4.12
3       9.10e-02        1.65e-02        5.90                   4.15
4       9.35e-02        1.85e-02        5.94                   4.19
======  ==============  ==============  =====================  =====================

The script takes the offset with the fewest failures over both points, then the fewest iterations. Offset 0 won clearly at 4.25 dB and tied with offset 1 at 4.30 dB, and it needs the fewest iterations at both. With offset 0 every dropped deviation gets the delta of the last kept one. A larger offset tells the check node that the dropped deviations are less likely than that, and at n_m = 6 this costs decoding. The reset value of OFFSET is taken from this sweep, so it is 0.

Curves
------

With offset 0, on 20,000 sectors a point:

==========  ==============  =========  ================  ==============  =========  ================
Eb/N0 (dB)  float failures  float FER  float iterations  fixed failures  fixed FER  fixed iterations
==========  ==============  =========  ================  ==============  =========  ================
4.30        197             9.85e-03   3.88              248             1.24e-02   4.01
4.35        13              6.50e-04   3.31              24              1.20e-03   3.38
4.40        2               1.00e-04   3.05              1               5.00e-05   3.09
==========  ==============  =========  ================  ==============  =========  ================

The float crossing lies between 4.30 and 4.35 dB and the fixed crossing just above 4.35 dB. The waterfall is steep, about a decade of FER or more per 0.05 dB, so even a twofold error in a failure rate moves a crossing by only a few thousandths of a dB. At 4.40 dB the counts are too small to compare the two decoders, but they only set the slope of the fixed-point interpolation, and a fixed-point rate three times higher there would move its crossing by 0.0015 dB. The fixed-point decoder needs at most 0.13 iterations more than the float decoder on average.
