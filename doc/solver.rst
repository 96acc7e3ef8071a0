Eigen-solver
============

The eigen-solver trains the TEQ. It takes one job at a time from a four-entry
queue, reads the line's correlations, and finds the TEQ taps w and the target
response b that minimize the mean squared error between the TEQ output and the
delayed, shortened reference. For each candidate delay it forms the reduced
matrix R_delta = Rxx - Rxy Ryy^-1 Ryx, finds its smallest eigenvector by shifted
inverse iteration, and keeps the delay with the smallest error. The taps of the
best delay are written to the TEQ's staging copy and committed in one cycle.

All arithmetic is binary32. This document fixes the order of every
floating-point operation, so a C model written from it matches the RTL bit for
bit. The model must be compiled without floating-point contraction
(``-ffp-contract=off``) and without fast-math options.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``ctl_slv_job_valid``
     - in
     - 1
     - a job is offered
   * - ``slv_ctl_job_ready``
     - out
     - 1
     - the queue takes the job this cycle (see `Job queue`_)
   * - ``ctl_slv_job``
     - in
     - struct
     - ``gmb_slv_job_t``, see `Job parameters`_
   * - ``slv_ctl_job_refused``
     - out
     - 1
     - pulse: the job offered this cycle was refused
   * - ``ctl_slv_abort``
     - in
     - 4
     - per-line abort, bit l for line l
   * - ``slv_cor_rd_valid``
     - out
     - 1
     - correlation read request
   * - ``slv_cor_rd_line``
     - out
     - 2
     - line of the request
   * - ``slv_cor_rd_addr``
     - out
     - 9
     - word address, see `Correlation memory`_
   * - ``cor_slv_rd_data``
     - in
     - 48
     - signed word, valid exactly two cycles after the request
   * - ``slv_teq_tap_valid``
     - out
     - 1
     - staging write of one tap
   * - ``slv_teq_tap_line``
     - out
     - 2
     - line of the staging write
   * - ``slv_teq_tap_index``
     - out
     - 5
     - tap index i
   * - ``slv_teq_tap_value``
     - out
     - 18
     - signed tap
   * - ``slv_teq_commit``
     - out
     - 1
     - pulse: copy the line's staging taps into its inactive bank
   * - ``slv_teq_commit_line``
     - out
     - 2
     - line of the commit
   * - ``slv_teq_commit_gen``
     - out
     - 4
     - generation of the job; the TEQ commits only if it is still the line's
   * - ``slv_ctl_done``
     - out
     - 1
     - pulse: a job has ended
   * - ``slv_ctl_result``
     - out
     - struct
     - ``gmb_slv_result_t``, valid with ``slv_ctl_done``

The top module ``gmb_slv`` has one parameter, ``NUM_LINES`` (1 or 4). In the
one-line build only line 0 exists, and a job or abort of another line is
refused or ignored.

Job parameters
--------------

A job is a packed ``gmb_slv_job_t`` defined in ``gmb_slv_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Field
     - Bits
     - Range
     - Meaning
   * - ``line``
     - 2
     - 0..3
     - line whose correlations are read and whose taps are written
   * - ``gen``
     - 4
     - any
     - line generation when the job was queued, returned with the commit
   * - ``taps``
     - 6
     - 8..32
     - L, TEQ taps
   * - ``window``
     - 8
     - 1..128
     - Nb, length of the target response b
   * - ``delays``
     - 6
     - 1..32
     - D, number of candidate delays
   * - ``delay0``
     - 10
     - any
     - first candidate delay; delay t of the job is delay0 + t
   * - ``cor_exp``
     - 6
     - 0..63
     - Ey, normalization of ryy and c: value = word x 2^-Ey
   * - ``rxx_exp``
     - 6
     - 0..63
     - Ex, normalization of rxx: value = word x 2^-Ex
   * - ``load_exp``
     - 6
     - 0..63
     - El, diagonal loading is ryy(0) x 2^-El
   * - ``shift_exp``
     - 6
     - 0..63
     - Es, first shift of R_delta is its mean diagonal x 2^-Es
   * - ``pivot_exp``
     - 6
     - 0..63
     - T, a pivot must reach 2^-T of its diagonal
   * - ``iterations``
     - 6
     - 1..63
     - I, inverse iterations per delay

Ey and Ex must bring the three estimates to one scale, because only their ratio
matters to the solution. For example, when ryy and c are sums over 2^K periods
and rxx a sum over one period with the same product shift, Ey = K and Ex = 0.
Es must be smaller than T, or a valid R_delta can trip the pivot test (its
shifted pivots are about 2^-Es of its diagonal and above). Typical values are
El = 12, Es = 16, T = 20 and I = 24.

A job with ``taps``, ``window``, ``delays`` or ``iterations`` outside its range
is refused.

Result
------

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Field
     - Bits
     - Meaning
   * - ``line``
     - 2
     - line of the job
   * - ``gen``
     - 4
     - generation of the job
   * - ``status``
     - 2
     - ``SLV_OK``, ``SLV_COND``, ``SLV_ALL_FAILED`` or ``SLV_ABORTED``
   * - ``delay``
     - 10
     - chosen delay, delay0 + t_best (wrapping); zero unless ``SLV_OK``
   * - ``delay_index``
     - 5
     - t_best; zero unless ``SLV_OK``
   * - ``mse``
     - 32
     - binary32 bits of the chosen delay's MSE mu; zero unless ``SLV_OK``
   * - ``failed``
     - 32
     - bit t set if delay t failed; bits at and above D are zero
   * - ``residual``
     - 32
     - binary32 bits of the chosen delay's relative residual; zero unless
       ``SLV_OK``
   * - ``tap_scale``
     - 9
     - signed s, taps are round(w x 2^s); zero unless ``SLV_OK``

``SLV_COND`` is the conditioning flag. It is raised by the Ryy pivot tests and
by a TEQ vector that is zero or not finite. ``SLV_ALL_FAILED`` means that every
delay failed. Taps are written and committed only with ``SLV_OK``. The
``failed`` bits are valid with ``SLV_OK`` and ``SLV_ALL_FAILED`` and zero
otherwise.

Correlation memory
------------------

The solver reads the line's correlations as 48-bit signed words. It sends at
most one request per cycle and the data returns exactly two cycles later.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
     - Read by a job
   * - m, m = 0..31
     - ryy(m)
     - m < L
   * - 32 + m, m = 0..127
     - rxx(m)
     - m < Nb
   * - 160 + m, m = 0..189
     - c(m)
     - m < L + Nb + D - 2

With y the received samples and x the reference, the solver expects
ryy(m) = sum y(n) y(n - m), rxx(m) = sum x(n) x(n - m) and
c(m) = sum y(n) x(n - tau) with tau = delay0 - (L - 1) + m, each sum over the
averaging length. So for delay d = delay0 + t, the cross-correlation
Ryx(i, j) = E[y(n - i) x(n - d - j)] is c(t + j - i + L - 1), which lies in
0 .. L + Nb + D - 3. Word 160 is the lag delay0 - L + 1.

The words are read in address order: ryy(0..L-1), then rxx(0..Nb-1), then
c(0..L+Nb+D-3), all at the start of the job.

Arithmetic
----------

Every operation is IEEE 754 binary32 with round to nearest, ties to even, with
these changes:

* Subnormal inputs are read as zero of the same sign.
* A result is rounded as IEEE 754 rounds it, with gradual underflow. If the
  rounded result is subnormal, it is replaced by zero of the same sign, which
  is the sign of the exact result. Note that an exact result in
  [2^-126 - 2^-150, 2^-126) rounds to 2^-126 on the subnormal grid and so is
  kept, although its 24-bit rounding would lie below 2^-126. A C model gets
  this by computing in float and then flushing.
* A result of magnitude 2^128 or more after rounding is infinity of its sign.
* Every NaN result is the quiet NaN 0x7FC00000. Invalid operations (inf - inf,
  0 x inf, 0 / 0, inf / inf, square root of a number below zero) give it, and so
  does every operation with a NaN input.
* An exact zero sum is +0, and -0 + -0 is -0. x / 0 is infinity with the
  XOR of the signs for finite nonzero x. The square root of -0 is -0.
* There is no fused multiply-add. Divide and square root are correctly
  rounded.

We write fl(a + b), fl(a - b), fl(a x b), fl(a / b) and fl(sqrt a) for one
rounded operation. Integers converted to binary32 are rounded to nearest even.

Two helpers recur:

* SCALE(x, k) multiplies x by 2^k exactly. Zero, infinity and NaN are kept,
  a result below 2^-126 in magnitude is zero of x's sign, and one of 2^128 or
  more is infinity of x's sign.
* DOT(a, b, n) for n >= 0 splits the sum over four lanes. For lane
  l = 0..3, s_l = +0, then s_l = fl(s_l + fl(a_k x b_k)) for
  k = l, l + 4, l + 8, ... while k < n. The result is
  fl(fl(s_0 + s_1) + fl(s_2 + s_3)). DOT(a, b, 0) is +0. SUM(a, n) is DOT with
  every b_k = 1.0, which is the same as adding a_k itself.

Comparisons read subnormal inputs as zero, treat -0 and +0 as equal, and are
false when either side is NaN.

Algorithm
---------

The job runs these steps in order. Indices start at zero. Matrices are
symmetric, and only their lower triangle (j <= i) is ever formed.

Conversion
~~~~~~~~~~

Each correlation word v becomes SCALE(fl(v), -E), with E = Ey for ryy and c and
E = Ex for rxx. fl(v) rounds the 48-bit integer to 24 significant bits. Zero
becomes +0. We write ryy, rxx and c for the converted values from here on.

Cholesky factorization
~~~~~~~~~~~~~~~~~~~~~~

CHOL(A, n, delta) factors the symmetric n x n matrix A plus delta on its
diagonal into G G^T and keeps the reciprocals r_j of the diagonal of G. Row i of
G is G(i, 0..i). For j = 0 .. n-1:

1. d_j = fl(A(j, j) + delta)
2. p_j = fl(d_j - DOT(G(j, 0..j-1), G(j, 0..j-1), j))
3. The pivot passes if p_j is finite, p_j > 0 and p_j >= SCALE(d_j, -T). If it
   fails, CHOL stops and reports failure.
4. G(j, j) = fl(sqrt p_j) and r_j = fl(1 / G(j, j))
5. For i = j+1 .. n-1:
   G(i, j) = fl(fl(A(i, j) - DOT(G(i, 0..j-1), G(j, 0..j-1), j)) x r_j)

Triangular solves
~~~~~~~~~~~~~~~~~

FWD(G, r, b, n) solves G y = b by rows. For i = 0 .. n-1:

  y_i = fl(fl(b_i - DOT(G(i, 0..i-1), y(0..i-1), i)) x r_i)

BACK(G, r, y, n) solves G^T v = y by columns, so that it reads G by rows. It
starts with t = y. For k = n-1 down to 0:

  v_k = fl(t_k x r_k), then t_i = fl(t_i - fl(G(k, i) x v_k)) for i = 0 .. k-1.

So t_i receives its updates in the order k = n-1, n-2, ..., i+1.

Ryy and the conditioning test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ryy is the L x L Toeplitz matrix Ryy(i, j) = ryy(i - j).

1. CHOL(Ryy, L, +0), the unloaded factorization. If any pivot fails, the job
   ends with ``SLV_COND``. Its factor is not used further.
2. delta = SCALE(ryy(0), -El). CHOL(Ryy, L, delta) gives the loaded factor G
   with reciprocals r. If a pivot fails, the job ends with ``SLV_COND``.

The test runs on the unloaded Ryy because loading hides a singular Ryy. On a
DC-only line every ryy(m) equals some P > 0. Unloaded, p_0 = P and p_1 is P
minus the rounded square of fl(P x fl(1 / fl(sqrt P)))), which is zero or a few
units of rounding of P, far below P x 2^-T for T up to about 20, so the job ends
with the flag. Loaded with El = 12, every later pivot would be about
2^-12 x P x k / (k - 1) and would pass. A silent line fails at p_0 = +0.

Per delay
~~~~~~~~~

For t = 0 .. D-1 the solver runs the following steps for delay d = delay0 + t.
Any failure marks delay t failed and moves on to the next delay.

Z. The L x Nb matrix Z = G^-1 Ryx is formed by forward substitution, one
column at a time but computed row by row. For i = 0 .. L-1 and j = 0 .. Nb-1:

  Z(i, j) = fl(fl(c(t + j - i + L - 1) - DOT(G(i, 0..i-1), Z(0..i-1, j), i)) x r_i)

R_delta. For 0 <= j <= i < Nb:

  R(i, j) = fl(rxx(i - j) - DOT(Z(0..L-1, i), Z(0..L-1, j), L))

Shift. md = fl(SUM(R(0, 0), R(1, 1), ..., R(Nb-1, Nb-1), Nb) / Nb), where Nb is
converted to binary32 exactly. If md is not finite or md <= 0, the delay fails.
For attempt a = 0 .. 3 the shift is sigma_a = SCALE(md, 4a - Es), so every retry
raises it sixteenfold. Attempt a runs CHOL(R, Nb, sigma_a), giving the factor H
with reciprocals q. If it fails and a < 3, R is formed again from Z as above
(the factorization overwrote it in place) and the next attempt runs. If attempt
3 fails, the delay fails. The shift used below is sigma = sigma_a of the
attempt that passed.

Inverse iteration. The start vector is b_j = (128 + j) / 128 for
j = 0 .. Nb-1, exact in binary32. For k = 1 .. I:

1. y = FWD(H, q, b, Nb), then v = BACK(H, q, y, Nb)
2. nv = DOT(v, v, Nb). If nv is not finite or nv <= 0, the delay fails.
3. rn = fl(1 / fl(sqrt nv))
4. b_prev = b, then b_j = fl(v_j x rn) for every j

After the last iteration b is the eigenvector estimate and rn, b_prev are those
of iteration I.

MSE. The MSE is b^T Rxx b - norm(Z b)^2 (norm is the Euclidean norm), formed
without R, which the factorization destroyed.

1. a_m = DOT(b(0 .. Nb-1-m), b(m .. Nb-1), Nb - m) for m = 0 .. Nb-1, where
   the k-th product is b_k x b_(k+m)
2. e_0 = a_0 and e_m = fl(2 x a_m) for m >= 1
3. xq = DOT(rxx(0 .. Nb-1), e, Nb)
4. u_i = +0, then u_i = fl(u_i + fl(Z(i, j) x b_j)) for j = 0 .. Nb-1, for
   each i = 0 .. L-1
5. zq = DOT(u, u, L)
6. mu = fl(xq - zq). If mu is not finite, the delay fails.

Residual. tau = fl(sigma + mu) and, for every j,
e_j = fl(fl(b_prev_j x rn) - fl(tau x b_j)). Then
rho = fl(fl(sqrt DOT(e, e, Nb)) / md).

This is the residual norm(R_delta b - mu b) relative to the mean diagonal, because
the last iteration solved (R_delta + sigma I) v = b_prev, so that
R_delta b = b_prev x rn - sigma b up to the rounding of the solves. It is
computed for every delay that does not fail.

Best delay. The first delay that does not fail becomes the best. A later one
replaces it only if its mu is strictly smaller, so ties go to the smaller delay.
The best delay keeps its t, mu, rho and b.

Taps
~~~~

If every delay failed, the job ends with ``SLV_ALL_FAILED``. Otherwise:

1. Z is formed again as above for t = t_best.
2. u is formed from Z and the best b as in MSE step 4.
3. w = BACK(G, r, u, L).
4. If any w_i is not finite, or every w_i is zero, the job ends with
   ``SLV_COND``.
5. Let wm be the largest abs(w_i) and e its exponent, so that
   2^e <= wm < 2^(e+1). The scale is s = 16 - e, which puts the largest tap in
   [2^16, 2^17).
6. tap_i is w_i x 2^s, rounded to the nearest integer with ties to even and
   clamped to [-131072, 131071]. Only a value that rounds up to 2^17 is
   clamped.

The solver writes tap_i for i = 0 .. L-1 and zero for i = L .. 31, in index
order, one per cycle. The commit follows on the cycle after the last write, and
``slv_ctl_done`` with ``SLV_OK`` is on the same cycle as the commit. The TEQ
applies tap_i to x(n - i).

Residual bound
~~~~~~~~~~~~~~

The reported residual rho must stay at or below 2^-6 for every job that ends
with ``SLV_OK`` on the accuracy set of loops. The same bound holds for the
residual norm(R_delta b - mu b) / md computed in double precision from the
double-precision R_delta and the solver's b. The eigenvector has unit norm to
within rounding, abs(norm(b) - 1) <= Nb x 2^-23.

The residual bound applies to the chosen delay, whose eigenvector becomes the
taps. The unit norm holds for the eigenvector of every delay that does not
fail. A delay that is not chosen can exceed the residual bound when its
R_delta is badly conditioned, and it still competes on its MSE.

Job queue
---------

The solver holds up to four jobs in arrival order. A job is taken when
``ctl_slv_job_valid`` and ``slv_ctl_job_ready`` are both high.
``slv_ctl_job_ready`` is high whenever the queue has a free entry, from the
first cycle after reset ends. A job that is offered and taken this cycle is refused
instead, with a pulse on ``slv_ctl_job_refused``, if its line already has a job
queued or running, if its line does not exist in the build, or if a parameter
is out of range. A refused job is not queued and produces no result.

Every queued job ends with exactly one ``slv_ctl_done`` pulse, at most one per
cycle. Jobs leave the queue in arrival order.

Abort
~~~~~

Bit l of ``ctl_slv_abort`` aborts line l's job. A queued job is marked aborted
and ends with ``SLV_ABORTED`` when it reaches the head of the queue, without
reading correlations. A running job stops within 64 cycles and ends with
``SLV_ABORTED``. After an abort no tap write and no commit of that job appears,
except that a commit on the same cycle as the abort has already been issued (the
TEQ's generation check refuses it after a soft reset). An abort acts on the jobs accepted before its cycle, so a job accepted on the
same cycle is not aborted. An abort of a line with no job does nothing. The line can queue a new job from the cycle after the
aborted job's done pulse.

Reset
~~~~~

Reset empties the queue, abandons a running job without a result and drives
every output low.

Microarchitecture
-----------------

The engine has four binary32 multiply lanes and four add lanes, which form the
four lanes of DOT, then a tree of two adders and one adder that combines the
lane sums, a post adder and multiplier for the subtraction and scaling after
each dot, one divider and one square root. The multiplier splits the 24 x 24
significand product into 12 x 12 partial products, so that no stage holds more
than a 16 x 16 multiply. The adder aligns, adds, normalizes and rounds in four
separate stages. The divider and the square root are radix-2 digit recurrences,
one quotient bit per stage, with the sticky bit from the final remainder.
Multiplier and adder take four cycles, the divider and the square root 27.
The post adder and multiplier take one more, for a register in front of each.
All five units and the conversion from 48-bit words round and pack through the
same package functions (``fp_round``, ``fp_pack`` and ``fp_leading_zeros`` in
``gmb_slv_pkg``), so a rounding rule lives in one place.

The sequencer is split in two. ``gmb_slv_seq`` holds the state machine, the
job and the loop counters, and it issues the passes. ``gmb_slv_scalar`` holds
the operands of every scalar step and the values those steps keep (the
loading, the pivot floor, the mean diagonal, sigma, rn, xq and mu), tracks the
best delay and builds the result. It follows the sequencer's state and
answers the tests that the sequencer branches on (the pivot, the mean
diagonal, the norm, mu and whether any delay passed).

Storage
~~~~~~~

The matrices share one RAM of four banks, each one float wide and 3,280 words
deep, so that a single element can be written. Bank b of word a holds element
4a + b of a row.

.. list-table::
   :header-rows: 1

   * - Region
     - Words
     - Layout
   * - R_delta and its factor H
     - 0 .. 2,111
     - packed lower triangle, row i starts at word (a + 1)(2a + b) for
       i = 4a + b and takes ceil((i + 1) / 4) words
   * - Z
     - 2,112 .. 3,135
     - transposed, column j at word 2,112 + 8j
   * - G
     - 3,136 .. 3,279
     - packed lower triangle like R_delta

The converted c(m) take a RAM of their own, 190 words deep, which a Z pass
reads one word ahead. The converted ryy and rxx, the reciprocals r and q, the
vectors b, b_prev, b_best and one work vector sit in flops. The work vector holds y, t and v of
the solves, then the diagonal copy of R_delta, e, u and w in turn. A row
buffer of 32 words holds the second operand of a dot.

Passes
~~~~~~

The sequencer runs the job as a series of passes, and between them the
scalar steps (pivot test, square root, reciprocal, v_k = t_k r_k, the mean
diagonal, mu, tau and rho) on the post units, the divider and the square root.
A pass issues one word of four elements per cycle. Word w of a dot carries
elements 4w .. 4w + 3, so element k always lands in lane k mod 4 as DOT
requires. Lanes past the end of a dot multiply -0 by +0, and adding that -0
leaves every lane sum exactly as it was, so a dot may run over whole words.

A dot pass keeps up to four independent dots in four slots and issues their
words in slot order. A lane sum leaves the adder four cycles after its word
went in, which is when the same slot's next word arrives, so the adder takes
its own output back as the running sum. A pass with fewer than four dots
leaves the missing slots empty, so a single dot (FWD, the norms, xq) issues a
word every fourth cycle. Cholesky columns, Z rows, R_delta rows and the a_m
use all four slots. The u_i use the same slots without the tree, one group of
four u_i per slot, with b_j broadcast to the four lanes.

The back substitution, the scaling of b, tau b and the residual are stream
passes, with no running sum, and issue a word every cycle.

Dot results are written one cycle after the post multiplier. A write to the
matrix RAM takes the port for one cycle, and the issue skips that cycle. After
the last word of a pass we wait until its results are written (32 cycles for
dots, 12 for stream passes with an add, 8 for products) before the next pass
starts, so every pass reads what the previous one wrote. Each loop count is
set by L, Nb, D and I, so no data can make the solver hang.

An abort stops the issue, the correlation reads and the tap writes at once,
then waits 40 cycles for the lanes to drain before the done pulse, so the
aborted job ends 42 cycles after the abort.

Cycle count
~~~~~~~~~~~

With W(n) = floor(n / 4) + 1, one delay costs about the following. The
measured column is a job at L = 32, Nb = 128 and I = 24.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Measured
   * - Z
     - sum over i < L of (Nb W(i) + Nb + W(i) + 33)
     - 23,741
   * - R_delta
     - sum over i < Nb of (4 ceil((i + 1) / 4) ceil(L / 4) + i + 1 + ceil(L / 4) + 39)
     - 81,792
   * - mean diagonal
     - 4 ceil(Nb / 4) + 65
     - 193
   * - CHOL of R_delta
     - sum over j < Nb of (4 W(j) (1 + ceil((Nb - j - 1) / 4)) + Nb - j - 1 + 141)
     - 128,307
   * - one iteration
     - sum over i < Nb of 4 W(i) + sum over 0 < k < Nb of ceil(k / 4) + about 7,800
     - 18,331
   * - MSE and residual
     - about 3,700
     - 3,742

A delay takes 677,722 cycles at these sizes (a two-delay job minus a one-delay
job), against the specification's budget of 2,000,000. A retry of the shifted
factorization adds the R_delta and CHOL rows again. The job start (conversion
and the two Ryy factorizations) takes 14,888 cycles at L = 32 and the final
taps 25,707, so the whole one-delay job takes 718,315.
