Detector model
==============

The detector model is the C reference of brd_det_top. It writes bits through a partial-response channel with transition jitter, trains a parameter set from known data, and runs two detectors on the same trellis: the fixed-point windowed detector, which is bit-exact to the detection rules of the detector interface page, and a floating-point full-sector max-log-MAP detector with unquantized parameters. Testbenches call it through DPI-C, ``brd_det_model`` measures error rates with it, and ``brd_det_selftest`` checks it. It was written from the detector interface page alone, never from the RTL.

The sources are ``src/brd_det_*.c`` with ``include/brd_det_model.h``, and they share the random number generator and the sector type of the decoder's model. Every file in ``src`` goes into every simulation, so the model builds warning-free as C11.

Channel
-------

Bit b(k) is written as a(k) = +1 for a one and -1 for a zero, and the bits before a sector are zeros. The target is 1 + 2D + D^2 scaled to a peak of one, h = (1/4, 1/2, 1/4), so the noiseless sample is P (a(k)/4 + a(k-1)/2 + a(k-2)/4) with a peak P of 5/8 of the sample range (80 LSB at SAMPLE_W = 8). Its levels are -P, -P/2, 0, P/2 and P.

Jitter moves each transition by its own Gaussian amount. A transition at bit j is a step t(j) = a(j) - a(j-1) of plus or minus 2, and when it comes s(j) bit periods late, sample k moves by -t(j) s(j) P h(k - j) for k - j = 0 to 2. This is the first-order change of the step response, and it makes the noise depend on the data, since a run of equal bits has no jitter at all. We draw s(j) for every bit and use it only where a transition is, so the random stream does not depend on the data. White Gaussian noise of deviation sigma_w is added to every sample.

The SNR is the energy of the target response to one bit over the total noise power per sample, in dB:

  SNR = 10 log10(E_h / (sigma_w^2 + sigma_j^2)), with E_h = P^2 (h0^2 + h1^2 + h2^2) = 3 P^2 / 8

Here sigma_j^2 = 2 sigma_s^2 E_h is the jitter power per sample on random data, where a transition comes every other bit. The jitter share rho (0.5 unless the driver changes it) splits the noise, so sigma_w^2 = (1 - rho) E_h / 10^(SNR/10) and sigma_s^2 = rho / (2 x 10^(SNR/10)). At 12 dB, for example, sigma_s is 0.126 bit periods and sigma_w is 8.7 LSB at SAMPLE_W = 8.

Samples are rounded to the nearest integer (halves up) and saturate at -2^(SAMPLE_W-1) and 2^(SAMPLE_W-1) - 1. Every step uses the decoder model's logarithm and exponential and no fused multiply-add, so a seed gives the same samples on every host.

Training
--------

Training writes 2^18 random bits through the channel and uses the quantized samples from bit 4 on. For each branch pattern p the mean mu(p) of the sample vector (y(k), y(k-1), y(k-2)) is measured, which the length-3 target makes exact for every pattern. The noise vector is the sample vector less its mean. For each predictor set c a second-order predictor n(k) = w1 n(k-1) + w2 n(k-2) + e(k) is fitted by least squares, and sigma(c) is the deviation of e. We add 1/12 LSB^2 to the diagonal of the noise correlation so that a clean channel never gives a zero deviation. A first-order or no predictor can be chosen in the driver. With ``alike`` the eight sets share one predictor and one deviation, fitted over the pooled noise, and every bias is zero.

Training can also take given reads in place of the channel (``brd_det_train_samples``), as the equalizer's chained bench and error-rate study have equalized samples to train on. Each read gives its patterns from bit 4 on, so no pattern spans two reads, and the sums of all reads are taken before the fit.

The float model keeps the filter f(c) = (1, -w1, -w2) / sigma(c), the means and the biases ln sigma(c) - min ln sigma. Its branch metric, in nats, is

  BM(p, k) = (f(c) . y(k) - f(c) . mu(p))^2 / 2 + ln sigma(c) - min ln sigma

Quantization
------------

The fixed-point metric is K times the float one, where K is in metric units per nat. Since floor(D^2 / 2^BM_SHIFT) must equal K e^2 / 2, the filter is scaled by s = sqrt(K 2^(BM_SHIFT-1)). K is 16 unless the largest scaled tap would pass 127, in which case K is lowered until it fits. The register values are then

============  ==========================================================================
register      value
============  ==========================================================================
q(c, i)       round(s f(c, i)), limited to -128 to 127
B(c)          round(K (ln sigma(c) - min ln sigma)), limited to 0 to 255
M(p)          round(q(c, 0) mu0(p) + q(c, 1) mu1(p) + q(c, 2) mu2(p)) with the quantized q, limited to 16 bits
GAIN_SHIFT    the largest value up to 15 at which GAIN fits in 8 bits
GAIN          round(2 x 2^GAIN_SHIFT / K), at least 1
============  ==========================================================================

Rounding is half up throughout. The output scale of 2 reliability units per nat is the decoder model's QSCALE, so the detector's reliabilities sit where the decoder's own channel puts them. At SAMPLE_W = 8 and 12 dB this gives q near 15 to 20 for the newest tap, biases up to 6, GAIN = 128 and GAIN_SHIFT = 10.

Fixed-point detector
--------------------

``brd_det_detect_fixed`` follows the detection rules as written, with loops over windows, bits and states. Branch metrics are computed once per bit and pattern, and each window runs its forward recursion from max(0, jW - A), stores alpha at its symbol boundaries, and runs its backward recursion from min((j + 1)W + A, L) down to bit jW + 4, forming the soft output at each boundary on the way. Metrics are kept in 64-bit integers and reduced modulo 2^PM_W after every add, and every compare reads the wrapped difference. Two switches serve the self-tests: one keeps exact metrics without the modulo, and the other runs the whole sector as one window with no acquisition. The register-exact detector uses windows and the modulo rule.

``brd_det_detect_fixed_metrics`` runs the same detector and also returns, for every symbol m, the 16 forward metrics at boundary 4m + 4 as the window of m stores them, and the 16 backward metrics at the same boundary as its backward recursion passes them to the soft output. They are the values the recursions hold, reduced modulo 2^PM_W under the modulo rule, and the soft output of each symbol is formed from exactly these two sets. The outputs are the same as those of ``brd_det_detect_fixed``, which calls it without the metric arrays.

Float detector
--------------

``brd_det_detect_float`` runs max-log-MAP over the whole sector in double precision with the float parameters, starting both recursions with all states equal at the sector ends. It gives z and the differences d(eta) = L(z XOR eta) - L(z) in nats. For the decoder the differences are quantized by the fixed-point rule applied to K d:

  R(eta) = min(63, floor((GAIN K d(eta) + r) / 2^GAIN_SHIFT))

with r = 2^(GAIN_SHIFT - 1), or 0 when GAIN_SHIFT is 0, and with real arithmetic before the floor.

``brd_det_sector_symbols`` fills the decoder model's sector with z and R from either detector, so the error-rate chain is one call per detector followed by the decoder's fixed-point model. For the float detector it also fills the unquantized reliabilities with d in nats.

DPI
---

The entry points are declared in ``include/brd_det_dpi.h`` and ``include/brd_det_dpi.svh``. The model holds eight parameter sets and 16 sector buffers. A negative result is an error, and every refused call prints a line on standard error.

=================================================================  =====================================================================
entry point                                                        effect
=================================================================  =====================================================================
``brd_det_dpi_config(sample_w, w, a, e, n_bits, bm_shift, ...)``   checks and sets the configuration, resets all sets and buffers
``brd_det_dpi_param_word(set, offset, word)``                      writes GAIN (0x00C), SET[c] (0x100 + 4c) or MEAN[p] (0x200 + 4p)
``brd_det_dpi_param_read(set, offset)``                            reads the same words
``brd_det_dpi_train(set, seed, snr_centi_db, alike)``              trains and quantizes a set at that SNR
``brd_det_dpi_train_slots(set, first_slot, slots, n_bits)``        trains and quantizes a set on bits and samples 0 to n_bits - 1 of those sector slots
``brd_det_dpi_channel(slot, seed, snr_centi_db, n_bits, kind)``    fills a buffer with bits and samples
``brd_det_dpi_set_bit``, ``set_sample``, ``bit``, ``sample``       single bits and samples of a buffer
``brd_det_dpi_detect(slot, set, n_samples)``                       runs the fixed-point detector, returns the number of beats
``brd_det_dpi_beat(slot, b, words)``                               output beat b, words[0] holding bits 31:0
``brd_det_dpi_symbol(slot, m, hd, rel)``                           z and R(1) to R(15) of symbol m
``brd_det_dpi_metrics(slot, m, alpha, beta)``                      alpha and beta of symbol m at boundary 4m + 4, 16 each, 0 to 2^PM_W - 1
=================================================================  =====================================================================

Channel kind 0 writes random bits, kind 1 the bits set beforehand, and kind 2 random bits whose samples n_bits/4 to n_bits/2 - 1 are then forced to the largest positive sample, as a thermal asperity does. Sets start at the register reset values (GAIN = 1, GAIN_SHIFT = 0, all tables zero). A word with a must-be-zero bit set is refused and changes nothing, as the register file does. ``brd_det_dpi_config`` warns, but accepts, a PM_W whose half range does not exceed five branch metrics, because the modulo rule is still defined there. The DPI seeds its generators with fixed streams of the seed, so training and sectors do not depend on the order of calls.

Self-tests and driver
---------------------

``make -C dv/model check`` runs the decoder's self-tests and then ``brd_det_selftest``, which prints one PASS or FAIL line per check and ends with ``N passed, M failed``. The checks are:

* hand-computed branch metrics (DMAX, saturation of D^2 plus bias, samples before the sector), reliabilities (GAIN_SHIFT 0 and above, half rounding up, saturation at 63), soft output from wrapped alpha and beta, and ties going to the lowest v.
* one- and two-beat sectors against an exhaustive search over every path and its four history bits.
* windowed sectors against an independent constrained search, in which the boundary state of each symbol is held at v over the bits its window reads.
* the modulo recursion against exact metrics with the same windows, on random tables, trained sets and an asperity, for several SAMPLE_W, W and A.
* on a clean channel at 30 dB, the windowed detector, the full-sector recursion in exact metrics and the float detector all return the written bits.
* short sectors: every length within one window equals the full-sector recursion, and lengths past one window return the written bits at 25 dB.
* the metrics at every boundary: the same outputs with and without them, the soft output of every symbol formed again from its alpha and beta, every value within 0 to 2^PM_W - 1, differences from state 0 equal to those of the exact recursion modulo 2^PM_W, and a zero beta at the sector end, on trained sets, random tables and an asperity at three configurations.
* output beats against the decoder model's own unpacking, register words round trip for a trained set and the range ends, and the DPI entry points, including the soft output formed again from the metrics that ``brd_det_dpi_metrics`` returns.

``brd_det_model`` trains a set and runs both detectors over random sectors at one SNR. It prints the bit and symbol error rates of each, the sectors with any symbol error, the mean reliability and the share of saturated reliabilities.

=====================  ===========  =========================================
option                 default      meaning
=====================  ===========  =========================================
``--snr DB``           16           channel SNR
``--train-snr DB``     the SNR      SNR of the training data
``--sectors N``        20           sectors to run
``--bits N``           36,480       bits a sector
``--jitter X``         0.5          jitter share rho
``--order N``          2            predictor order, 0 to 2
``--alike``            off          all eight sets alike
``--scale X``          16           K, metric units per nat
``--sample-w N``       8            SAMPLE_W
``--seed N``           1            seed, sector s uses stream s
``--params``           off          print the trained registers
=====================  ===========  =========================================

Over 10 sectors at the default configuration it gives these rates:

=======  ==========================  ==========================  ===================
SNR      fixed-point BER / SER       float BER / SER             fixed, sets alike
=======  ==========================  ==========================  ===================
10 dB    1.92e-2 / 4.15e-2           1.90e-2 / 4.10e-2
12 dB    3.63e-3 / 7.36e-3           3.64e-3 / 7.34e-3           5.11e-3 / 1.16e-2
14 dB    3.24e-4 / 5.81e-4           3.18e-4 / 5.70e-4
=======  ==========================  ==========================  ===================

Limits
------

The forward acquisition is hard to observe. Moving the forward start four bits later changes no output in any of these tests, and in a sector of six windows at 12 dB it changed no alpha either, because the forward survivors merge well within 28 bits on trained and random tables. The engine testbench compares alpha at every boundary and adds sectors with a dropout in the acquisition, over which the survivors of the two phases of the alternating pattern never merge, and there a late forward start does change alpha. Moving the backward start is caught. The predictor coefficients are small at K = 16 (about 15 to 20 for the newest tap), which quantizes the second tap coarsely, and the float detector shows what that costs.
