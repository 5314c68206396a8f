Decoding algorithm
==================

This page gives every rule the decoder follows, bit-exactly. The C reference model in fixed-point mode and the RTL must produce the same output symbols, iteration counts and status fields for every input. Sizes are written with the configuration names of ``rtl/brd_pkg.sv``: ``Z``, ``P``, ``NB_COLS``, ``N_M`` (list length n_m), ``W_M`` (message width) and ``W_APP = W_M + 2``. ``MSG_MAX`` is 2^W_M - 1 and ``APP_MAX`` is 2^W_APP - 1.

Field
-----

GF(16) uses the primitive polynomial x^4 + x + 1 with alpha = 0x2. Elements are 4-bit vectors, addition is XOR, and multiplication follows the polynomial. The powers of alpha are:

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
e      0    1    2    3    4    5    6    7    8    9    10   11   12   13   14
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
a^e    0x1  0x2  0x4  0x8  0x3  0x6  0xC  0xB  0x5  0xA  0x7  0xE  0xF  0xD  0x9
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

Code
----

H has 3 block rows (layers) and ``NB_COLS`` block columns of Z x Z circulants, all nonzero. Symbol n = j*Z + c lies in block column j, and check m = i*Z + r lies in block row i. Row r of block (i, j) connects to symbol c = (r + s(i,j)) mod Z with the coefficient

    h(i, j, r) = alpha^((a(i,j) + b(i,j) * r) mod 15).

The table of (s, a, b) is in ``rtl/brd_code_pkg.sv`` and is described in :doc:`code`. The code has N = NB_COLS * Z symbols and K = (NB_COLS - 3) * Z information symbols (block columns 0 to NB_COLS - 4). The parity part is invertible, so a sector is encoded systematically. The syndrome of a word x is s(i, r) = sum over j of h(i,j,r) * x[j*Z + (r + s(i,j)) mod Z].

Channel symbols and messages
----------------------------

A channel symbol holds a hard decision z and 15 reliabilities R(eta) of 6 bits for the deviations eta = 1 to 15, where deviation eta stands for the field element z XOR eta. R(0) is 0. On entry each reliability is saturated to ``MSG_MAX`` (at W_M = 6 nothing changes). A symbol that the sector never delivered (early end of frame) is an erasure with z = 0 and every R(eta) = 0.

Messages use the same delta form. A C2V message is a hard decision z_c and 15 values c(eta) of ``W_M`` bits. Expanded to the check domain it is the 16-entry vector Cchk(y) = c(y XOR z_c) with c(0) = 0.

An APP word holds 16 reliabilities A(x) of ``W_APP`` bits indexed by field element x. Its minimum is always 0. Its hard decision hd(A) is the lowest x with A(x) = 0. The hard decision is recomputed wherever it is needed.

Permutation
-----------

An edge with coefficient h maps variable-domain element x to check-domain element h*x. A variable-domain vector U is carried to the check domain as Uchk(h*x) = U(x), and a check-domain vector is carried back as U(x) = Uchk(h*x).

Schedule
--------

An attempt runs iterations. Each iteration processes layers 0, 1 and 2 in that order. Within a layer every symbol is touched by exactly one row, so the rows of a layer are independent and their order within the layer does not change the result. The hardware takes rows in groups of P (group g holds rows P*g to P*g + P - 1) and the columns of a row in the order 0 to NB_COLS - 1. Layer i + 1 sees every APP update of layer i, and layer 0 of the next iteration sees every update of layer 2.

Processing a row
----------------

For row r of layer i, every column j has v = j*Z + (r + s(i,j)) mod Z and h = h(i, j, r). The steps below are done for all columns of the row with the APP values as they were before the row, then the APP of every column is replaced.

1. APP source. In layer 0 of the first iteration of an attempt the APP comes from the channel: A(x) = R(x XOR z), zero-extended to ``W_APP`` bits, and the old hard decision is the channel's z. Everywhere else A is the stored APP word of v and the old hard decision is hd(A).

2. Old C2V. In the first iteration of an attempt the old C2V is zero (z_c = 0, all c(eta) = 0). Otherwise it is the C2V that the same row produced for column j in the previous iteration of the attempt, rebuilt from the stored row state by the rule in step 6.

3. Extrinsic value. With Cvar(x) = Cchk_old(h*x), form D(x) = A(x) - Cvar(x) as a signed value, then

       T(x) = min(D(x) - min over y of D(y), APP_MAX).

   T is kept for step 7.

4. V2C message. Saturate and move to the check domain: V(h*x) = min(T(x), MSG_MAX). The message hard decision zv is the lowest y with V(y) = 0 (one always exists). The deltas are d(eta) = V(zv XOR eta) for eta = 1 to 15.

5. Truncation. Sort the 15 deviations by the key (d(eta), zv XOR eta) in ascending order, so equal deltas go to the lower field element. The first n_m - 1 deviations are kept with their deltas. The list sent to the check node is (0, 0) followed by the kept (eta, d(eta)) in that order, so it is sorted and starts with (0, 0). Every deviation not kept takes the fill value

       fill = min(d(eta_last) + offset, MSG_MAX),

   where eta_last is the last kept deviation and offset is the attempt's offset register value. The message seen by the check node is Q(eta) = d(eta) for kept deviations and Q(eta) = fill for the others.

6. Check node. Over the columns j = 0 to NB_COLS - 1 in order, the row accumulates beta, the XOR of every zv(j), the hard decision zv(j) of every column, and for each deviation eta the state (min1, idx1, min2, idx2). The state starts at (MSG_MAX, 0, MSG_MAX, 0) and column j updates it with Q = Q_j(eta):

   * if Q < min1: min2 and idx2 take min1 and idx1, and min1 and idx1 take Q and j;
   * otherwise, if Q < min2: min2 and idx2 take Q and j.

   A strictly smaller value wins, so the earlier column keeps a tie. The finished state (beta, zv of every column, and min1, idx1, min2, idx2 of every deviation) is the compressed row state that is stored.

   The C2V message for output column j is built from the finished state. For every deviation e:

   * the first choice is F(e) = min1(e) from column idx1(e) when idx1(e) is not j, and otherwise F(e) = min2(e) from column idx2(e);
   * the second choice exists only when the first choice is min1(e) and idx2(e) is not j, and is then S(e) = min2(e).

   For deviation eta the one-deviation term is F(eta). Each of the seven unordered pairs {e1, e2} with e1 XOR e2 = eta (e1, e2 nonzero and different) gives a pair term. When the first choices of e1 and e2 come from different columns the pair term is F(e1) + F(e2). When they come from the same column the pair term is the smaller of S(e1) + F(e2) and F(e1) + S(e2), taking only those whose second choice exists, or MSG_MAX when neither exists. Then

       c(eta) = min(MSG_MAX, F(eta), every pair term),  z_c = beta XOR zv(j).

   No value from column j itself ever enters the message for column j. Sums are formed at W_M + 1 bits before the final saturation.

7. APP update. With Cvar(x) = Cchk_new(h*x) for the new C2V,

       E(x) = T(x) + Cvar(x),    A_new(x) = min(E(x) - min over y of E(y), APP_MAX).

   A_new replaces the APP word of v. The new hard decision is hd(A_new).

Example of the pair rule: column 5 holds min1 of deviations 1 and 2 and column 9 holds min2 of both. For output column 9, F(1) = min1(1) and F(2) = min1(2) both come from column 5, so the pair {1, 2} of deviation 3 needs a second choice. Neither exists, because min2 of both came from column 9, so the pair term is MSG_MAX and column 9 never sees its own values.

Syndrome and stop rule
----------------------

The syndrome of the channel hard decisions z is formed while the sector loads. If it is zero the sector is not decoded: it reports zero iterations, converged, zero unsatisfied checks and zero changed symbols, and its output is the channel hard decisions.

Otherwise an attempt starts. The working syndrome starts as the channel syndrome, and every APP update whose hard decision changes from z_old to z_new adds h(i', r') * (z_old XOR z_new) to each of the three checks (i', r') of the symbol, each with its own coefficient. At the end of every iteration the syndrome therefore equals the syndrome of hd(A) over all symbols. After iteration k (counting from 1) of the attempt:

* if the syndrome is zero the attempt has converged and stops with k iterations;
* otherwise, if k equals the attempt's iteration limit, the attempt fails and stops with k iterations;
* otherwise iteration k + 1 starts.

The unsatisfied count is the number of nonzero checks of the syndrome when the attempt stops.

Retry
-----

When the first attempt fails and retry is enabled, a second attempt starts from the channel values with the retry offset and retry limit: the APP is taken from the channel again in its first layer, the old C2V is zero in its first iteration, and the working syndrome restarts from the channel syndrome. The status reports the second attempt (its converged flag, iterations and unsatisfied count) with the retry flag set. There is at most one retry. The offset, limit, retry enable, retry offset and retry limit in force are the register values sampled when the sector's first attempt starts (or, for a sector that is not decoded, when its result is formed).

Output
------

The output symbols are the final hard decisions hd(A) of the K information symbols, or the channel hard decisions z for a sector that was not decoded. The changed count is the number of information symbols whose output differs from the channel z.

Floating-point model
--------------------

The floating-point mode of the C model follows the same schedule, stop rule and check-node rule (min1, idx1, min2, idx2, first and second choices, pairs) in double precision. It keeps all 15 deviations (no truncation and no fill), applies no saturation anywhere, and takes the channel reliabilities before quantization. Where the fixed-point rule uses MSG_MAX (the starting min1 and min2, and a missing pair term) the float rule uses infinity. Ties are broken as in fixed point.

Channel model
-------------

The testbench and the error-rate runs use BPSK over AWGN. Bit b of a symbol x is (x >> b) & 1 and is sent as +1 for 0 and -1 for 1. For a noise variance sigma^2 = 1 / (2 * (K/N) * 10^(EbN0/10)) each received bit y gives L_b = 2 * y / sigma^2. The hard decision z has bit b set where L_b < 0, and R(eta) is the sum of the magnitudes of L_b over the bits set in eta, added in ascending bit order. The 6-bit channel reliability is min(63, floor(R(eta) * QSCALE + 0.5)) with QSCALE = 2 unless a run states otherwise.
