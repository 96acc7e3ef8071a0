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

Rounding with an unbounded exponent differs from gradual underflow in a narrow
band just below 2^-126. For example, 0x3F7FFFFF x 0x00800000 is exactly
(1 - 2^-24) x 2^-126, which the 24-bit rounding keeps below 2^-126, while
gradual underflow rounds it up to 0x00800000 on the subnormal grid. The model
follows the specification and returns 2^-126 for every result in
[2^-126 - 2^-150, 2^-126), as the floating-point units do. Solver data never
comes near this band, but the unit testbench of the floating-point units
reaches it.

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
* for the chosen delay of every job, the reported residual at or below 2^-6
  and the double-precision residual |R_delta b - mu b| / md at or below 2^-6;
* for the eigenvector of every delay that did not fail, chosen or not,
  | |b| - 1 | <= Nb x 2^-23.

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
   * - Largest | |b| - 1 | over 2,022 eigenvectors, as a fraction of Nb x 2^-23
     - 0.053
   * - Largest reported residual of a chosen delay
     - 2.6e-5
   * - Largest reported residual of a delay not chosen
     - 0.028 (loop 111, delay 13 of 15)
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

The residual of a delay that is not chosen is outside the bound in three
delays of two loops (111 and 177). The specification bounds the chosen delay only, so these are reported and do
not fail the run. ``make accuracy`` itself fails, because loop 126 is a miss
and the 18 eigenpairs above are over 0.5 dB, as listed in the known issues.

Accuracy on the RTL
-------------------

``make accuracy-rtl`` runs 24 loops of the same set through the RTL solver in
its unit testbench, one job each, and the scoreboard compares the MSE, the
chosen delay, the failed delays, the residual, the tap scale and every tap
with the model, bit for bit. Since the model's binary32 path is the one whose
shortening SNR the accuracy run measures, the figure holds for the RTL on
these loops. The testbench also checks the solver's own residual against the
2^-6 bound, and the unit norm of the eigenvector that the solver kept for the
taps, read from its registers, against Nb x 2^-23. The script picks the loops with ``--rtl-cases``: for each tap
count, eight windows spread from the smallest to the largest of the set, plus
loop 126, and writes them to ``dv/tests/cases/slv_accuracy_loops.txt``, cheapest
first. ``make unit-slv`` runs the first two of them as well.

.. list-table::
   :header-rows: 1

   * - Loop
     - L
     - Nb
     - D
     - Chosen delay index
     - Cycles
   * - 75
     - 8
     - 16
     - 7
     - 1
     - 246,818
   * - 88
     - 16
     - 19
     - 4
     - 0
     - 181,840
   * - 42
     - 8
     - 27
     - 13
     - 4
     - 819,645
   * - 41
     - 32
     - 16
     - 11
     - 1
     - 453,980
   * - 91
     - 16
     - 47
     - 5
     - 0
     - 668,738
   * - 102
     - 8
     - 42
     - 14
     - 3
     - 1,537,084
   * - 137
     - 32
     - 30
     - 7
     - 0
     - 589,838
   * - 127
     - 16
     - 30
     - 15
     - 3
     - 1,119,814
   * - 60
     - 8
     - 85
     - 4
     - 0
     - 1,220,666
   * - 117
     - 8
     - 57
     - 12
     - 0
     - 2,002,778
   * - 101
     - 32
     - 51
     - 4
     - 3
     - 669,004
   * - 132
     - 8
     - 70
     - 10
     - 1
     - 2,255,272
   * - 103
     - 16
     - 59
     - 9
     - 0
     - 1,642,939
   * - 126
     - 8
     - 108
     - 7
     - 1
     - 3,153,660
   * - 109
     - 16
     - 77
     - 9
     - 0
     - 2,442,036
   * - 155
     - 32
     - 63
     - 9
     - 1
     - 1,983,108
   * - 96
     - 8
     - 126
     - 14
     - 6
     - 8,230,800
   * - 178
     - 16
     - 89
     - 16
     - 1
     - 5,443,864
   * - 104
     - 32
     - 76
     - 13
     - 3
     - 3,764,914
   * - 181
     - 16
     - 128
     - 13
     - 5
     - 8,157,076
   * - 61
     - 16
     - 116
     - 16
     - 6
     - 8,448,426
   * - 89
     - 32
     - 94
     - 15
     - 0
     - 6,072,884
   * - 47
     - 32
     - 109
     - 14
     - 0
     - 7,238,240
   * - 56
     - 32
     - 122
     - 15
     - 0
     - 9,395,586

All 24 jobs ended ``SLV_OK`` and matched the model in every field, with the
residual and norm within their bounds (8,596 checks). Loop 126 is among them, so its miss of 0.512 dB is the RTL's as well.
The run takes about 7 minutes in the simulator, which is why it sits outside
CI.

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
  of the specification's table plus 20,000 cycles;
* the shifted factorizations that trip the conditioning test, as the
  sequencer takes them. The delays that tripped and still passed must be the
  delays that the model retried, no delay may trip more than four times, and
  a delay that tripped four times must be marked failed. The run fails unless
  at least one retry passed and one delay failed after every shift (it
  counts 4 of each).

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
       some delay and still ends ``SLV_OK``, then until every delay fails,
       and on another loop until some delays fail and the job still ends
       ``SLV_OK``.
   * - Accuracy loops
     - The first two loops of the RTL accuracy set.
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

Floating-point units
--------------------

The testbench ``tb_fpu`` drives the adder, multiplier, divider, square root
and both conversions against a C reference built on the host's float
arithmetic, which flushes subnormal inputs and outputs as the specification
says. Every pair of 28 corner operands, directed cases and 60,000 cycles of
random operands are compared bit for bit, with a reset in the middle. The
reference also classifies every operation by the special cases it reaches,
from the operands and its own unflushed result, and the run fails if a unit
reaches one of its cases fewer than four times.

.. list-table::
   :header-rows: 1

   * - Unit
     - Special cases that must be reached
   * - Adder
     - NaN input, infinite input, subnormal input, subnormal result flushed,
       overflow, invalid (inf - inf), tie
   * - Multiplier
     - the adder's cases, and an exact result just below 2^-126 that rounds
       up to 2^-126
   * - Divider
     - NaN, infinite and subnormal inputs, subnormal result flushed,
       overflow, division by zero, invalid (0 / 0, inf / inf)
   * - Square root
     - NaN, infinite and subnormal inputs, a negative operand
   * - Conversion from 48 bits
     - tie
   * - Conversion to 18 bits
     - NaN and infinite inputs, tie, clamp

The solver cannot meet most of these cases from legal correlation words, so
they are reached in this testbench only. The solver testbench reaches the
failure paths of the algorithm (the conditioning test, its retries and failed
delays) against the model.

``make unit-fpu`` runs it in the simulator and in Verilator and prints
``GMB-RESULT PASS fpu`` only if every result matched and every case was
reached.
