Reference model
===============

The reference model is a C library that decodes a sector the way the decoding algorithm page says, bit for bit, and builds the sectors that the testbench streams into the block. The testbench calls it through DPI-C, the driver ``brd_model`` runs it over many sectors for error-rate work, and ``brd_selftest`` checks it. The model was written from the decoding algorithm and interface pages, never from the RTL.

The library sources are in ``dv/model/src`` and all of them go into the DPI build. The driver (``main.c``) and the self-tests (``selftest.c``) are separate programs. The model needs gcc or clang, because the decoder uses their vector extensions.

Modes
-----

The fixed-point mode follows every rule of the decoding algorithm page for any Z, NB_COLS, n_m (4 to 10) and W_m (5 to 7). The lane count P is accepted and checked to divide Z, but it does not change any result, because the rows of a layer are independent. The outputs are the final hard decisions, the iteration count, the converged and retry flags, the unsatisfied checks, the changed symbols, and the data and status beats exactly as the interface page lays them out.

The floating-point mode runs the same schedule, stop rule, retry and check-node rule in double precision. It keeps all 15 deviations, saturates nothing, and starts from the channel reliabilities before quantization. A missing pair term and the initial min1 and min2 of a row are infinity.

Two parts of the fixed-point decoder are written for speed, and the self-tests hold a plain transcription of the rules that every sector must match. The truncation takes the n_m smallest keys (V(y), y) over the 16 check-domain elements, so the first key is the message hard decision and ties go to the lower element without a sort. The check node forms the pair terms of a column that holds no minimum once per row. A column whose own min1 or min2 entries touch neither eta nor the best pairs takes those values, since its own first and second choices can only be larger.

Channel and sectors
-------------------

A sector is built from a seed alone, so the same seed gives the same sector on every machine. The generator is xoshiro256** seeded through splitmix64, and the Gaussian samples come from the polar form of Box-Muller. Its logarithm and exponential are the model's own, built from correctly rounded operations only, and the channel code is compiled without fused multiply-add, so no quantized reliability depends on the C library.

The AWGN channel is the one of the decoding algorithm page: random information symbols are encoded systematically, every bit goes out as BPSK, and R(eta) is the sum of the magnitudes of the bit LLRs L_b over the bits of eta, added in ascending bit order, then quantized with QSCALE (default 2).

====  ======  ===========================================================================
kind  name    sector
====  ======  ===========================================================================
0     AWGN    random codeword over the AWGN channel at the given Eb/N0
1     ZERO    all-zero codeword, every reliability 63
2     BURST   AWGN sector with symbols burst_start to burst_start + burst_length - 1 erased (z = 0, all R = 0)
3     TIE     AWGN sector in which, for every symbol, the deviations at sorted places n_m - 3 to n_m take the value of the first of them, so two kept and two dropped deltas tie
4     CUSTOM  all symbols erased, to be set by the caller
5     RANDOM  uniform random hard decisions and reliabilities, which practically never converge
====  ======  ===========================================================================

The encoder factors the 3Z x 3Z parity part once per code (LU over GF(16) with row pivoting) and then solves it for each codeword. A singular parity part is reported when the code is loaded.

Building and running
--------------------

``make -C dv/model`` builds into ``build/model`` at the repository root: the driver, the self-tests, a static library and a shared library for simulators that load one. ``make -C dv/model check`` runs the self-tests, which print one PASS or FAIL line each, end with ``N passed, M failed``, and exit non-zero on any failure. ``make -C dv/model clean`` removes the build folder. The code tables are taken from ``dv/cfg`` (``CFG_DIR`` overrides it).

The driver runs sectors at one Eb/N0 and prints one line per sector and a summary. Sector s always uses stream s of the seed, so the results do not depend on the number of threads.

=====================  ===========================  =========================================
option                 default                      meaning
=====================  ===========================  =========================================
``--code PATH``        dv/cfg/code_z304_c30.txt     code table
``--sectors N``        100                          sectors to run
``--ebn0 DB``          4.0                          Eb/N0 in dB
``--mode M``           fixed                        ``fixed`` or ``float``
``--kind K``           awgn                         ``awgn``, ``zero``, ``burst``, ``tie`` or ``random``
``--burst-start N``    0                            first erased symbol of a burst
``--burst-length N``   64                           erased symbols of a burst
``--p N``              16                           lanes, checked to divide Z
``--nm N``             6                            list length n_m
``--wm N``             6                            message width W_m
``--offset N``         0                            fill offset
``--limit N``          20                           iteration limit
``--retry``            off                          enable the retry attempt
``--retry-offset N``   1                            fill offset of the retry
``--retry-limit N``    20                           iteration limit of the retry
``--qscale X``         2                            channel quantization scale
``--seed N``           1                            seed of the sectors
``--threads N``        1                            worker threads
``--quiet``            off                          summary only
=====================  ===========================  =========================================

For example, from the repository root::

    build/model/brd_model --ebn0 4.4 --sectors 1000 --threads 4 --quiet

A sector line gives the iterations, converged, unsatisfied checks, changed symbols, the retry flag and the information symbols that differ from the ones sent (``errors``). A sector fails when it did not converge or any information symbol is wrong, so a miscorrection counts as a failure. The summary gives the failure rate, the unconverged count, the average iterations and the decoding CPU time per sector and per iteration.

DPI-C entry points
------------------

``include/brd_dpi.h`` declares the entry points and ``include/brd_dpi.svh`` holds the matching imports. The model keeps one code and configuration, set by ``brd_model_init``, and 16 numbered slots, each holding a sector and its last decoding result. A slot is built, optionally changed, told the framing, decoded, and then read.

==============================  ===================================================================
function                        use
==============================  ===================================================================
brd_model_init                  loads the code table, checks it against Z and NB_COLS, sets P, n_m and W_m, returns 0 or -1
brd_model_beats_in              N/2 input beats
brd_model_beats_out             ceil(K/16) data beats plus the status beat
brd_model_edge_coef             h(i, j, r) of the loaded code
brd_model_gf_mul, _gf_inv       field product and inverse
brd_model_build                 builds a sector of a kind from a seed, Eb/N0, QSCALE and burst, returns 0 or -1
brd_model_set_symbol            sets the hard decision and 15 reliabilities of one symbol
brd_model_get_symbol            reads them back
brd_model_input_beat            192-bit input beat m, ignored bits zero
brd_model_set_input_beat        replaces the two symbols of beat m
brd_model_set_framing           beats delivered (symbols from 2 x beats on are erasures) and the length-error flag
brd_model_decode                fixed-point decode with OFFSET, LIMIT, RETRY_EN, RETRY_OFFSET, RETRY_LIMIT and the tag, returns the output beat count or -1 for an illegal register value
brd_model_output_beat           64-bit output beat m, the data beats first and then the status beat
brd_model_result                iterations, converged, unsatisfied, changed, retry and length error
brd_model_hd, brd_model_app     final hard decision and APP value of any symbol
brd_model_trace_unsatisfied     unsatisfied checks after an iteration of the reported attempt (0 gives the channel)
brd_model_vnu_issue             extrinsic value and V2C list of one edge
brd_model_vnu_retire            APP update of one edge
brd_model_cnu_clear, _add       check-node row built from V2C lists, column by column
brd_model_cnu_output            C2V message of one column
brd_model_cnu_state, _beta      stored row state of one deviation, and beta
==============================  ===================================================================

A new framing, symbol or beat clears the slot's result, so a slot must be decoded again before its output is read. Building a slot resets its framing to a full sector without a length error.

Self-tests
----------

The self-tests cover the field tables (every product against shift-and-add and the powers of alpha, every inverse), the generator against the published xoshiro256** sequence, the channel bit-error rate and the reliability sums, the encoder at three sizes, the truncation tie rule of the design review (R6) and random truncations against a full sort, the pair rule of the design review (R3) on the check-node function, the noiseless codeword (zero iterations), the all-zero saturated codeword, a noisy default sector at 4.5 dB in both modes, the output beats, retry, the iteration limit, early end of frame, ties, an erasure burst, a random word, smaller configurations with other n_m and W_m, the DPI layer, and seven runs of the fixed-point decoder against the plain transcription of the rules.

Speed
-----

At the default size one fixed-point iteration took about 8 ms of CPU time and a sector of three iterations about 24 ms, measured with the driver on a shared host. The floating-point mode took about 18 ms per iteration. Encoder set-up takes about 20 ms once per code.
