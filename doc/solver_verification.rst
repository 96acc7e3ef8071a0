Solver model and accuracy
=========================

The eigen-solver is checked against a C model written from the Eigen-solver
specification alone. The model (``dv/model/gmb_slv_model.c``) runs a job on one
line's 48-bit correlation words and returns what the solver returns: status,
chosen delay, MSE, failed delays, residual, tap scale and the 32 taps. It has
two paths through the same code. The binary32 path is bit-exact and gives the
expected values of the unit testbench. The double path runs the same steps in
double precision and is only used for the accuracy bounds.

Binary32 path
-------------

Every value is carried in a C ``double`` that holds a binary32 number exactly.
Each operation of the specification is done once in double and then rounded
to 24 significant bits, ties to even, with an unbounded exponent. A result
below 2^-126 then becomes a zero of its sign and one of 2^128 or more becomes
infinity. Double has 53 bits, more than 2 x 24 + 2, so rounding twice gives the
correctly rounded binary32 result for add, subtract, multiply, divide and
square root.

The model follows the specification's order of operations literally: the
four-lane split of DOT and the combination of its lane sums, the column order of
CHOL, the row order of FWD and the column order of BACK, the running sums of
``u``, and the retries of the shifted factorization. The model library is
compiled with ``-ffp-contract=off`` and without fast-math options, so the
compiler can neither fuse nor reorder any of these operations.

Note that the Arithmetic section of the specification gives two underflow rules
and calls them equal, but they differ in a narrow band just below 2^-126. For
example, 0x3F7FFFFF x 0x00800000 is exactly (1 - 2^-24) x 2^-126. Rounding
with an unbounded exponent keeps it below 2^-126 and flushes it to +0, while
gradual underflow rounds it up to 0x00800000. The model implements the first
rule. Solver data never comes near this band, but a unit test of the
floating-point units can.

Double path
-----------

The double path runs the same steps without the extra rounding and without the
flush. It keeps the pivot test, the shift retries and the failure rules, and it
returns the MSE and eigenvector of every delay, which the accuracy run compares
with SciPy.

Training correlations
---------------------

The model also makes the words that a training line leaves in the
correlation memory. The training symbol has N = 2^log2n samples with every tone
except DC and Nyquist at one power and a random QPSK phase, 3,000 rms. It is
sent periodically with no cyclic extension through a synthesized loop, white
noise is added at a given SNR, and the received samples are rounded to 16 bits.
The loop kinds are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Impulse response
   * - tail
     - Bulk delay of 2 to 11 samples, a short onset, and two to five decaying
       modes (pole radius 0.80 to 0.97) that the TEQ can partly cancel.
   * - short
     - An FIR one to three samples shorter than the window. The TEQ fits it
       in more than one way, so the smallest eigenvalues of R_delta lie close
       together.
   * - silent
     - All samples zero.
   * - DC
     - A constant level of 1,000 to 8,999.

We read the correlator as follows. ryy(m) and c(m) are sums over 2^K whole
periods after one period of warm-up, and rxx(m) is a sum over one period of
the training symbol. The reference is indexed by the position in the period,
so x(n - tau) and x(n - m) wrap within the period. Every 32-bit product is
shifted right arithmetically by the product shift before it is added, and each
sum saturates at 48 bits (the generator reports a saturation). A job on these
words uses Ey = K and Ex = 0. The first candidate delay is the loop's bulk
delay plus L/4, less D/2, and never below zero.

Accuracy run
------------

``make accuracy`` runs the binary32 and double paths on 200 loops and compares
them with SciPy. The loops are fixed: tap counts cycle through 8, 16 and 32,
windows are drawn from 16 to 128 and delay counts from 4 to 16, two loops in
five are short and the rest are tail loops, with noise at 35 to 65 dB. Every
job uses N = 1,024, K = 4, no product shift, El = 12, Es = 16, T = 20 and I =
24.

For each loop the script builds Ryy, Rxx and Ryx in double precision from the
same words, loads Ryy with ryy(0) x 2^-El as the solver does, and forms
R_delta for every delay. ``scipy.linalg.eigh`` gives the smallest eigenpair of
each R_delta, and the reference picks the delay with the smallest eigenvalue,
ties to the earlier one. The shortening SNR of a target b at delay d is

  SNR = 10 log10( b^T Rxx b / b^T R_delta(d) b )

taken with the reference's eigenvector at its delay and with the model's b at
the model's delay. A loop is within target if the two differ by at most
0.5 dB. Every loop where they differ by more, or where the model does not end
``SLV_OK``, is printed as a miss, and the last line is
``GMB-ACCURACY loops=200 within=<n> worst_db=<x>``.

The script also checks:

* every eigenpair of the double path against ``eigh``: the MSE must not lie
  below the smallest eigenvalue and at most 0.5 dB above it, and b must lie
  within the bound of the gap theorem (|R b - mu b| over the gap) of the
  eigenvectors whose eigenvalues are closest to its Rayleigh quotient;
* for the chosen delay of every job, | |b| - 1 | <= Nb x 2^-23, the reported
  residual at or below 2^-6, and the double-precision residual
  |R_delta b - mu b| / md at or below 2^-6.

It prints each failed check and fails the target on any miss or failed check.
The run takes about 25 seconds.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Measured
   * - Loops within 0.5 dB of SciPy
     - 199 of 200
   * - Largest SNR difference
     - 0.512 dB (loop 126, 8 taps, window 108)
   * - Loops within 0.1 dB
     - 174
   * - Loops whose reference has lambda2 < 1.5 lambda1 (and < 1.1 lambda1)
     - 172 (109)
   * - Double-path eigenpairs checked
     - 2,022
   * - Eigenpairs more than 0.5 dB above lambda1
     - 18, worst 0.911 dB
   * - Largest | |b| - 1 |, as a fraction of Nb x 2^-23
     - 0.038
   * - Largest reported residual
     - 2.6e-5
   * - Largest double-precision residual
     - 2.6e-5
   * - Largest relative error of the 18-bit taps against w of the model's b
     - 2.1e-5

The one miss and all 18 eigenpair failures come from the same cause.
Where several of the smallest eigenvalues of R_delta lie within a few percent
of each other, 24 inverse iterations from the fixed start vector have not yet
removed the components along the second and third eigenvectors, so the
Rayleigh quotient stays above lambda1. The double path shows the same excess,
so it is the algorithm and not binary32 rounding. In loop 126 two candidate
delays are both about 0.5 dB above their lambda1, and the model picks the
other one. No loop of this set needed a raised shift, so the retry path is
covered by the unit testbench alone.

Unit testbench
--------------

The unit testbench ``tb_slv`` drives a four-line ``gmb_slv`` and a one-line
instance. It answers the correlation read port from model-generated words
exactly two cycles after each request and drives random data in all other
cycles, so that a read taken at the wrong cycle does not go unnoticed. A
scoreboard takes the model's result for every job that the solver accepts and
checks:

* the refusal of every offer, and that ``slv_ctl_job_ready`` is high while
  fewer than four jobs are in flight;
* the correlation reads of the running job, word by word in address order,
  and that a job aborted in the queue reads nothing;
* the staging writes (index order, one per cycle, value against the model),
  the commit on the cycle after the last write with the job's line and
  generation, and the done pulse on the same cycle;
* every field of the result, bit for bit, in arrival order;
* that an aborted running job ends within 64 cycles with no write or commit
  after the abort, and that every job ends within four times the cycle count
  of the specification's table plus 20,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Jobs
   * - Refusals
     - Taps 7 and 33, window 0 and 129, delays 0 and 33, iterations 0, an
       abort of an idle line, and two jobs offered to the one-line build.
   * - Random loops
     - 8, 16 and 32 taps with windows of 16 to 96, and a 96-sample window at
       six iterations.
   * - Best delay inside
     - The first loop whose best of six delays is neither the first nor the
       last candidate.
   * - Singular lines
     - A silent and a DC-only line, which must end ``SLV_COND``.
   * - Retry and failed delays
     - rxx(0) is lowered step by step until the model raises the shift for
       some delay and still ends ``SLV_OK``, then until every delay fails.
   * - Queue and aborts
     - Jobs of all four lines back to back, a second job of line 1 (refused),
       an abort of line 2 in the queue and of line 0 while it runs, a new
       line-0 job right after its done pulse, and an abort during the staging
       writes.
   * - Reset
     - A reset during a running job with another queued, then a job offered
       in the first cycle out of reset.
   * - Budget
     - 32 taps, a 128-sample window and 24 iterations with one and with two
       delays. The difference in job length is printed as
       ``GMB-SLV cycles_per_delay=<n>`` and must not exceed 2,000,000.

``make unit-slv`` runs the testbench in the simulator from unknown values and
in Verilator from random values. It prints ``GMB-RESULT PASS slv checks=<n>``
only if every check passed and at least 1,000 were made.
