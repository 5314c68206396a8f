Message word length
===================

Every V2C and C2V message carries unsigned reliabilities of W_m bits, counted in steps of 1/QSCALE of a log-likelihood ratio. At the default (W_m = 6, QSCALE = 2) one LSB is 0.5 and a message spans 0 to 31.5. The APP words are W_app = W_m + 2 bits wide. This page gives the measurements behind both widths. They come from ``make wordlength``, which runs outside CI and leaves its tables in ``build/study/wordlength``.

Method
------

We size the words the way *An Efficient Implementation of Lattice-Ladder Multilayer Perceptrons in Field Programmable Gate Arrays* sizes its fixed-point datapaths. The fixed-point block runs beside its floating-point model on the same input, and the difference between their outputs is measured by the mean absolute error (MAE), the root mean square error (RMSE) and the maximum magnitude error (MME), the three measures listed in its Notations. Its Section 1.2.1 (Specifics of Artificial Neural Networks) adds the rule we follow for the APP: a recurrent part accumulates error when its signals are too narrow, so paths with feedback are given wider words than feed-forward ones.

The check node is the feed-forward part, so we measure it open loop, with nothing of the fixed-point result fed back:

1. The float decoder of the model decodes 500 noisy default sectors at Eb/N0 = 4.35 dB with an iteration limit of 20. This is close to the float model's failure rate of 1e-3 (see :doc:`error_rate`). The 500 sectors took 1,636 iterations, which gives 44,760,960 C2V messages.
2. At every row, the extrinsic vector T of every column is scaled by QSCALE, rounded to the nearest integer (halves up) and saturated to W_app bits, exactly as a channel reliability is quantized. It is then made into the fixed-point V2C message in two ways. A full message keeps all 15 deviations, saturated to MSG_MAX. A truncated message follows every rule of :doc:`algorithm`, with n_m = 6 and offset 0.
3. The fixed-point check node of the reference model forms the C2V message of every column from these V2C messages, and it is compared with the float C2V message scaled by QSCALE.

Both C2V messages are expanded to the check domain and compared element by element, so a message whose hard decision moved under rounding is still compared value by value. The element that holds the float hard decision is left out, which gives 15 entries per message and 671,414,400 in all. Errors are given in LSB.

An entry counts as saturated when its scaled float value is above MSG_MAX. The totals compare the fixed-point value with the float value as it is, so a saturated entry adds its full clipping error. The in-range figures leave the saturated entries out and show the rounding error alone.

For every sector the driver also checks that its float decoding gives the same hard decisions and iteration counts as the model's own float decoder. No sector differed.

Results
-------

All entries, against the unclipped float value:

===  =========  ===========  =============  =====  ======  =====
W_m  lists      range (LLR)  saturated (%)  MAE    RMSE    MME
===  =========  ===========  =============  =====  ======  =====
5    full       15.5         15.21          3.108  10.014  161.5
5    truncated  15.5         15.21          3.195  10.044  161.5
6    full       31.5         2.72           0.797  3.957   129.5
6    truncated  31.5         2.72           0.984  4.133   129.5
7    full       63.5         0.05           0.340  0.737   65.5
7    truncated  63.5         0.05           0.549  1.467   65.5
===  =========  ===========  =============  =====  ======  =====

Entries whose float value is in range:

===  =========  =====  =====  ====  ================
W_m  lists      MAE    RMSE   MME   beyond 1 LSB (%)
===  =========  =====  =====  ====  ================
5    full       0.347  0.655  23.8  2.04
5    truncated  0.428  0.935  24.5  4.46
6    full       0.335  0.622  29.2  1.78
6    truncated  0.520  1.316  38.4  6.07
7    full       0.333  0.615  29.2  1.73
7    truncated  0.542  1.410  44.1  6.39
===  =========  =====  =====  ====  ================

With full lists the in-range error hardly depends on the width. It is the rounding of the inputs, at most half an LSB for a one-deviation term and one LSB for a pair term, and its MAE is close to the third of an LSB that the sum of two rounded inputs gives. The rare larger errors (under 2% of entries beyond one LSB) come from ties that rounding creates. Two columns that round to the same value hand min1 to the earlier one, and two elements that both round to zero move the message hard decision. Either one changes which column or deviation a pair term uses, and because the trellis takes at most two deviations the output can then jump by many LSB.

The width decides the range. At W_m = 5 about one entry in seven is clipped at 15.5 and the MAE is nine times that of W_m = 7. At W_m = 6 clipping touches 2.7% of entries and the MAE is 0.80 LSB, about 0.4 of a log-likelihood ratio. Truncation to six entries adds 0.09 LSB of MAE at W_m = 5 and about 0.2 LSB at the wider widths, where the dropped float values are no longer clipped and the fill value falls further below them.

Clipping those entries cost nothing in decoding. In the closed-loop runs below, W_m = 6 and W_m = 7 gave the same failures, iterations and symbol errors on all 2,000 sectors. W_m = 6 is also the width of the channel reliabilities, so nothing is lost on entry, whereas W_m = 5 would halve their range. W_m = 5 decoded slightly better in this run (23 failures against 30). That difference is within the noise of 2,000 sectors, and clipping overconfident messages can help min-sum decoders a little. We keep W_m = 6.

The APP loop
------------

The APP is the one path with feedback. Every layer forms T = A - C_old and writes back A = T + C_new, so the APP of a symbol carries its channel value plus the latest C2V message of each of its three checks, round after round. With W_app = W_m + 2 the sum of four terms of at most MSG_MAX each always fits (4 x 63 = 252 at W_m = 6), so the APP is never clipped and the loop holds no saturation at all. If the APP were only W_m bits, its upper part would be clipped while the full old C2V is still subtracted in the next iteration. The extrinsic value then falls short, and the error returns in every layer, which is the accumulation that the reference document warns of for recurrent parts.

We checked this closed loop, with the fixed-point decoder (n_m = 6, offset 0) on 2,000 sectors at 4.30 dB:

=====  ===  =====  ========  ========  ==========
model  W_m  W_app  failures  FER       iterations
=====  ===  =====  ========  ========  ==========
float                19      9.50e-03  3.85
fixed  5    7        23      1.15e-02  4.00
fixed  6    8        30      1.50e-02  4.03
fixed  7    9        30      1.50e-02  4.03
fixed  6    7        30      1.50e-02  4.03
fixed  6    6       130      6.50e-02  4.79
=====  ===  =====  ========  ========  ==========

An APP as wide as the messages quadruples the failures and adds 0.8 iterations on average. One extra bit gave the same result as two on these sectors. We did not measure how often the APP passes 2 x MSG_MAX. The second bit removes the last clipping from the loop, so the APP update is exact for every input and not only for the sectors we ran.
