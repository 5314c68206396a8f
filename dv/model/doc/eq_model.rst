Equalizer model
===============

The equalizer model is the C reference of brd_eq_top. It writes bits in the default read format, reads them back through a continuous-time channel sampled by a free-running ADC, and runs the read through the equalizer in a fixed-point mode, which follows the equalization rules of the equalizer interface page bit for bit, or in a floating-point mode of the same structure. It also holds the register file, the counters and the live coefficients that carry from read to read. Testbenches call it through DPI-C, ``brd_eq_model`` measures lock with it, and ``brd_eq_selftest`` checks it. It was written from the equalizer interface page, the package constants and the top-level ports alone, never from the RTL.

The sources are ``src/brd_eq_*.c`` with ``include/brd_eq_model.h`` and ``include/brd_eq_dpi.h``, and they share the random number generator of the decoder's model. The interpolator table comes from the generated header ``include/brd_eq_interp_table.h``.

Reads
-----

``brd_eq_run`` takes the ADC samples of one read, the register values sampled at its first beat and the live coefficients, and forms the interpolated beats m = 0, 1, 2, ... in order until the next beat would need a sample past the read. For each beat it first makes the loop step into the beat, with the timing error of beat m - 32 and the gains of the beat's mode, then checks that the beat is formed, applies every LMS update of a beat up to g - 32 of the global beat stream, interpolates and filters the eight samples, and then does the work that the beat's samples allow: the tone sums of ZPS, the preamble-aided timing error of an ACQ or SYNC beat, the mark search, the FDTS/DF decisions up to two samples before the newest one, and the timing error and gradient of the DATA beat before it. The mode of beat m is known before its samples, because it depends only on beat counts and on a mark found in an earlier beat.

Both modes keep every quantity in the units of the fixed-point rules, held as a double. Fixed-point values are integers well below 2^53, so the doubles hold them exactly, and every right shift is a floor of an exact power-of-two scaling. The float mode uses the same code and leaves out the floors and the saturation of x and y. Its interpolator uses the windowed-sinc weights at the exact fraction of the position, normalized to a sum of one, its angles come from atan2, and its coefficients are acc / 2^14 unrounded. The loop clamps (the proportional limit and the range of F) and the accumulator limits are kept in both modes, because they belong to the structure.

The model reads some rules of the page where it is silent as follows.

* DRAIN beats step the loop with the tracking gains. Only the step into the first DRAIN beat after m_d matters to the output, because it places beat m_d + 1, whose samples complete the decisions and the update of beat m_d.
* ZPS beats never step the loop, so their gains are not needed.
* A COEF_LOAD written while a first beat takes the pending load stays pending for the next read.
* LOOP_GAIN bit 31 is a must-be-zero bit, and "31 turns a path off" is read as the field value 31.
* A COEF write must have bits 31:10 clear, so a sign-extended negative value is refused.
* The interpolator rule "the tap of largest magnitude" compares the rounded weights. The self-test gets the committed table from the formula this way.

Coefficients across reads
-------------------------

``brd_eq_live_t`` holds the ACC_W accumulators, the global beat count g and a queue of gradients not yet applied, each with its beat and LMS_MU. An update applies the outer taps one by one and the two neighbours of MAIN_TAP together, as the page says. A read that takes a COEF_LOAD sets the accumulators to COEF[i] x 2^14 and empties the queue before its first formed beat, and a read with no formed beat hands its load on to the next read with a formed beat. The coefficients that beat m_d used, T(m_d), phase and delta are kept with the read, and the DPI latch copies them into COEF_LIVE, FINAL_T and ZPS_PHASE.

Channel
-------

The written bits are 1,024 bits of the preamble 1100 repeated (ending in 00), the 32-bit mark 0xD3638F33 bit 0 first, N_BITS random data bits and 64 random tail bits. The level before the write is -1. A transition at bit boundary i is a step from -1 to +1 (or back) whose shape is

  g(t) = 1 + (2 / pi) atan(2 (t - i - s(i)) / PW50)

so its derivative is a Lorentzian pulse of width PW50 at half height. We use this arctangent step because the detector's target 1 + 2D + D^2 acts on NRZ levels. A Lorentzian pulse per transition would leave no DC, and no FIR could equalize it to that target. The read-back r(t) is the sum of all steps, taken over the 64 transitions on each side of t. The model takes each ADC sample from a table of the step, which is within about 2e-9 LSB of the exact sum, and forms the exact sum instead within 1e-4 LSB of a rounding step, so every quantized sample is that of the exact sum. At PW50 = 2 the sample of one bit at its centre is 0.295 with 0.165 on each side, close to the target shape.

Jitter moves each transition by its own Gaussian amount s(i) in bit periods, drawn for every bit. White Gaussian noise is added to every ADC sample. The ADC samples at t(k) = gate + phase + k / T bit periods, where T is the period ratio (ADC samples a bit), the gate is a random bit of the first 256 of the preamble and the phase is uniform in one bit. Each sample is G r(t) plus noise, rounded (halves up) and limited to ADC_W bits, with the ADC gain G = 0.625 x 2^(ADC_W - 1). So a long run reads 0.625 of full scale, and with a unity main tap (y = 2^(OUT_W - ADC_W) r) the output of a long run sits at the detector's peak of 0.625 of full scale of OUT_W (80 LSB at the default). The read gate closes at the end of the tail, and the read keeps its whole beats.

The SNR is defined as in the detector model, against the energy of the target response at that peak:

  SNR = 10 log10(E_h / (sigma_w^2 + sigma_j^2)), with E_h = G^2 (1/16 + 1/4 + 1/16) = 3 G^2 / 8

The jitter share rho (0.5 by default) gives sigma_w^2 = (1 - rho) E_h / 10^(SNR/10), and the jitter deviation sigma_s is set so that the jitter power per sample on random data, one half of sigma_s^2 G^2 times the sum of g'(n + 1/2)^2 over n, is rho E_h / 10^(SNR/10). At PW50 = 2 and 13.7 dB, sigma_w is 3.6 ADC LSB and sigma_s is 0.16 bit periods.

Ideal front end and MMSE coefficients
-------------------------------------

The ideal front end samples the same read-back with the same ADC at the bit centres t = k + 1/2, so its timing is known. Its FIR has N_TAPS taps in COEF units and its main tap on the sample of bit k - 1 for output k, which matches where the target puts its largest tap. ``brd_eq_mmse_train`` fits the taps by least squares to the target values TARGET0 a(k) + TARGET1 a(k-1) + TARGET2 a(k-2) over 2^16 random bits. ``brd_eq_mmse_coef`` rounds them to COEF_W bits for a COEF_LOAD. At 13.7 dB the set is (-7, -4, -100, 79, 332, 79, -100, -6, 3, -10), and the main tap above 256 shows how much the FIR must lift the high frequencies of this channel.

Our reference SNR is 13.7 dB. There the ideal front end's output has 9.65 dB of SNR against the target energy, which is where the detector's and decoder's fixed-point chain crosses a sector failure rate of 1e-3 on the detector's own channel. The equalizer's output noise is coloured, so this is an estimate of the chain's operating point, not a measured crossing. The chain's crossing measured since by ``make eq-fer`` lies near 16.1 dB with the equalizer and 15.7 dB with the ideal front end (``doc/eq_error_rate.rst``), so 13.7 dB is well below the operating point.

DPI
---

The entry points are declared in ``include/brd_eq_dpi.h`` and ``include/brd_eq_dpi.svh``. The model holds one register file, one set of live coefficients and 16 read slots. A negative result is an error, and every refused call prints a line on standard error.

======================================================  =================================================================
entry point                                             effect
======================================================  =================================================================
``brd_eq_dpi_open(adc_w, out_w, n_taps, ...)``          checks and sets the parameters, resets the model
``brd_eq_dpi_reset()``                                  registers, counters, readback and live coefficients to reset, g = 0
``brd_eq_dpi_write(addr, data, strb)``                  APB write, returns PSLVERR
``brd_eq_dpi_read(addr, data)``                         APB read, returns PSLVERR
``brd_eq_dpi_read_open(open)``                          sets STATUS bit 1 as the testbench sees it
``brd_eq_dpi_channel(slot, seed, t, pw50, snr, ...)``   writes and reads one read into a slot, returns its input beats
``brd_eq_dpi_preamble(bits)``                           preamble length of later reads
``brd_eq_dpi_adc_beat``, ``set_adc_beat``, ``bit``      ADC beats and written data bits of a slot
``brd_eq_dpi_start(slot, tag)``                         samples the registers and takes a pending COEF_LOAD
``brd_eq_dpi_run(slot, beats, length_error)``           runs the read, returns its output beats
``brd_eq_dpi_out_beat(slot, b, samples, last, tag)``    output beat b
``brd_eq_dpi_outcome(slot, words)``                     found, beats, n, short, length error, M, m_f, k_end, m_d, first g
``brd_eq_dpi_trace(slot, m, ...)``                      P(m), T(m), TE(m), mode and the last ADC sample of beat m
``brd_eq_dpi_latch(slot)``                              COEF_LIVE, FINAL_T and ZPS_PHASE from a read that found its mark
``brd_eq_dpi_count(slot)``                              counts a read in its counters
``brd_eq_dpi_mmse(pw50, snr, rho, coef)``               MMSE coefficients in COEF format
======================================================  =================================================================

The register rules that depend on the cycle are kept by the order of calls. In every cycle the testbench calls, in this order, ``read`` for an access in its setup phase, ``latch`` for a sector whose last output beat is accepted, ``start`` for a read whose first beat is accepted, ``write`` for an access in its access phase, and ``count`` for a sector whose last output beat was accepted in the cycle before. So a first beat sees neither a write nor a COEF_LOAD of its own cycle, a CLEAR keeps the reads counted in its cycle, and a counter shows a read from the second cycle after its acceptance. Runs must follow the order of the starts, because the live coefficients and the global beat count pass from each read to the next.

Self-tests and driver
---------------------

``make -C dv/model check`` also runs ``brd_eq_selftest``, which prints one PASS or FAIL line per check and ends with ``N passed, M failed``. The checks are:

* the interpolator table of 4, 6 and 8 taps against its formula, recomputed in C.
* the CORDIC within 4 units of the exact angle on 256 angles in all four quadrants, at two radii, and on the axes.
* FDTS/DF against a separately written exhaustive search over 200,000 random cases, a quarter of them with tied samples.
* the register file: reset values at two parameter sets, unmapped and unaligned addresses, writes to read-only registers, every range limit, byte strobes, must-be-zero bits, COEF_LOAD pending in STATUS and taken by a first beat.
* a noiseless read at T = 1 with the MMSE set loaded finds its mark with no decision error, and its output is within 12 LSB of the written data's target values (RMS below 3 LSB).
* the float and fixed modes on the same noiseless read at T = 1.001 find the same mark and differ by less than 1.5 LSB RMS.
* eight reads at 30 dB each at T offsets of -0.2%, 0 and +0.2% from FREQ_INIT = 1.0, and at each end of the T range (FREQ_INIT 983,040 and 1,114,112) at the end and 0.2% inside it, lock and find their mark with the default registers and the MMSE set.
* reads through the DPI layer: a full sector with tlast and tag, FINAL_T and COEF_LIVE after the latch, a read without a mark giving one beat, a truncated read closed as a length error giving a short sector, the four counters and CLEAR.
* three reads with LMS on move the outer taps and hold the main tap and the difference of its neighbours.

``brd_eq_model`` runs reads from the channel at several T offsets and counts, for each, the reads that lock, that miss the mark, that find it at the wrong bit (the tentative decisions of the first 1,024 data bits match the data better at a shift of one or two bits) and that slip later (the same over the last 1,024 bits). It also gives the tentative bit error rate of the locked reads. Each read starts from the reset coefficients, or with the MMSE set loaded (the default), with LMS off. ``make -C dv/model eq-lock`` runs it with ``EQ_LOCK_ARGS`` (1,000 reads at 13.7 dB unless set) at offsets of -0.2%, 0 and +0.2% and at the ends of the T range.

Lock
----

The figures below come from ``brd_eq_model`` runs with full sectors and the MMSE set loaded, at 13.7 dB. They were measured with the first default format (a 1,024-bit preamble), the first register defaults and a loop that still took the gains of beat m rather than of beat m - D_T. The defaults were changed after them, to a 2,048-bit preamble, ZPS = 0x00000610, MODE = 0x00400048 and LOOP_GAIN = 0x0B070A08, and the lock figures of the present defaults are in the equalizer's error-rate page. A miss is a read that found no mark, which is what SYNC_MISS_COUNT counts, and a failure is a miss, a mark at the wrong bit or a slip.

==========  ==========  =======  =========================  =====  ======  =========  =====
LOOP_GAIN   ZPS         SNR      T                          reads  misses  wrong bit  slips
==========  ==========  =======  =========================  =====  ======  =========  =====
0x0E0A0A08  0x00040508  13.7 dB  0.998 / 1.000 / 1.002      600    0 0 0   57 53 61   296 291 289
0x0E0A0A08  0x00040508  16 dB    0.998 / 1.000 / 1.002      300    0 0 0   15 10 13   96 78 97
0x09060A08  0x00000510  13.7 dB  0.998 / 1.000 / 1.002      600    0 0 0   12 6 4     5 7 9
0x09060A08  0x00000510  16 dB    0.998 / 1.000 / 1.002      300    0 0 0   4 4 7      53 44 48
0x09060A08  0x00000510  13.7 dB  0.9375 / 0.9394 (low end)  300    0 0     2 5        19 7
0x09060A08  0x00000510  13.7 dB  1.0625 / 1.0604 (high end) 300    0 0     1 3        6 1
0x0B070A08  0x00000510  13.7 dB  0.998 / 1.000 / 1.002      300    0 0 0   4 3 2      4 0 2
0x0B070A08  0x00000510  16 dB    0.998 / 1.000 / 1.002      300    0 0 0   5 1 0      0 0 0
0x0B070A08  0x00000510  25 dB    0.998 / 1.000 / 1.002      100    0 0 0   0 0 0      0 0 0
==========  ==========  =======  =========================  =====  ======  =========  =====

Each row is one run of ``brd_eq_model`` (the program of ``make -C dv/model eq-lock``) with ``--reads``, ``--snr``, ``--loop-gain``, ``--zps`` and, at the ends, ``--freq 0.9375`` or ``--freq 1.0625``, seed 1. At the ends FREQ_INIT is set to the end and the ADC runs at it or 0.2% inside it, because F cannot follow a period past its clamp.

No read misses its mark, so SYNC_MISS_COUNT stays at zero, but with the default LOOP_GAIN and ZPS more than half of the full sectors at 13.7 dB lose the bit. The tracking integrator at KI_TRK = 14 is too slow for the frequency error that ZPS leaves. ZPS measures the tone over 8 beats. From the tone's amplitude and the output noise we estimate that at 13.7 dB its frequency error has a deviation of about 70 angle units, or 2.7e-4 of T, and single reads traced at 13.7 to 20 dB showed 84 to 168 units. The phase then walks off faster than KP_TRK = 10 pulls it back. Windows of 16 beats from beat 0 (ZPS = 0x00000510, which keeps M_J = 72) and tracking gains KP_TRK = 7, KI_TRK = 11 (LOOP_GAIN = 0x0B070A08) bring the failures down to 1.7% at 13.7 dB and 0.7% at 16 dB, with no failure in 300 reads at 25 dB. KP_TRK = 6 acquires as well at 13.7 dB, but the loop is unstable at D_T = 32 once the decisions are clean (25 of 30 full reads at +0.2% slip at 30 dB), because the gain of the timing detector rises as the decision errors fall. None of these settings meets a target of no failure in 20,000 reads at the operating point, and those runs were not made.

With the reset coefficients (main tap 256 alone) no read finds its mark at the default SYNC_THRESH, even at 30 dB. The correlation peak of the mark then stays between 700 and 900 against 1,760 with an equalized output, because this FIR leaves the high frequencies of a PW50 = 2 channel too low. So a testbench must load a coefficient set before it expects marks on this channel.

Limits
------

The timing error of an ACQ beat reaches the loop 32 beats later. With the default ZPS and MODE the ACQ beats are 72 to 95, so they only ever see the zero errors of ZPS beats, and KP_ACQ and KI_ACQ change no output. The tracking gains do the whole acquisition from beat 104, while the mark is already being searched for. FDTS/DF of depth 2 errs on about 12.5% of the bits at 13.7 dB, because its three-sample window sees only a part of the target's distance, so the DATA loop runs on noisy decisions.
