TEQ filter
==========

The TEQ (``gmb_teq``) filters every sample of an enabled line with the 32 taps of
the bank named in the sample's tag. It works on arrival: a beat from the timing
stage is taken in one cycle, and its outputs leave a fixed number of cycles
later with the same tags. Nothing in the TEQ ever stalls, so the only flow
control is ``teq_tim_ready``, which tells the timing stage when the next beat
may come.

The unit has three parts:

* ``gmb_teq`` holds the delay lines, the step schedule, the tag FIFO and the
  output register,
* ``gmb_teq_coef`` holds the coefficient banks and serves the table port,
* ``gmb_teq_mac`` is the arithmetic pipeline.

Schedule
--------

An output sample needs 32 products. The CPE has 8 multipliers and two samples
per beat, and the line card has 16 multipliers and one sample per beat.

.. list-table::
   :header-rows: 1

   * - Build
     - Multipliers
     - Tap groups per sample
     - Steps per beat
     - Beats accepted
   * - CPE
     - 8
     - 4 (taps 0-7, 8-15, 16-23, 24-31)
     - 8
     - one every 8 cycles
   * - Line card
     - 16
     - 2 (taps 0-15, 16-31)
     - 2
     - one every 2 cycles

The steps run sample by sample and, within a sample, group by group. In the
CPE, step k works on sample k / 4 of the beat and tap group k mod 4. Each
step feeds one group of sample and tap pairs to the multipliers.

A slot counter paces the input. When a beat arrives, the counter is loaded
with steps - 1 and counts down. ``teq_tim_ready`` is high when the counter is 0
or 1 and no beat arrives in this cycle, so a beat seen ready in cycle t arrives
in t + 1 and finds the multipliers free. For the line card this gives the
pattern ready, beat, ready, beat, which is 4 beats in 8 of every 11 cycles.

Delay lines
-----------

Each line has its own delay line of the 31 samples before the current beat,
in flops. When a beat arrives, its samples are shifted in and the resulting
window (32 samples in the line card, 33 in the CPE, newest first) is copied to
a working register. The steps read only that copy, and the coefficients of
the job's line. A copy costs 512 or 528 flops, but it means that a soft reset,
or the next beat of the same line, can never change a sample that is already
being filtered.

For sample s of a beat, tap i multiplies window entry i + (S - 1 - s), where S
is the number of samples per beat. Each step uses fixed window positions, so
the operand select is an AND-OR of constant-indexed entries, keyed by the step.

A soft reset clears the line's delay line in the cycle of the command pulse.
The beat that the TEQ takes in that same cycle was tagged before the soft
reset, keeps the window it already has, and is filtered with the old samples.
The next beat of the line sees a cleared delay line. This matches the timing
stage, which counts a beat popped in the soft reset cycle in the new
generation. Global reset clears delay lines and banks.

Arithmetic pipeline
-------------------

Every stage holds at most one multiply or one adder level, and every sum is
exact.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Width (bits)
   * - operands
     - registered samples and taps of one group
     - 16 and 18
   * - products
     - one 16 x 18 product per multiplier
     - 34
   * - tree levels 1 to log2 M
     - pairwise adds, one level per stage
     - 35 to 37 (CPE), 35 to 38 (line card)
   * - accumulator
     - adds the groups of one sample, loaded by the first group, with the
       carry out of the low 19 bits kept apart until the next group
     - 39
   * - round
     - arithmetic right shift by s - 1 (a left shift by 1 for s = 0)
     - 40
   * - shift
     - adds 1 and shifts right by 1, which gives (v + 2^(s-1)) >> s
     - 39
   * - saturate
     - clamps to [-2^23, 2^23 - 1]
     - 24

The sum of 32 products of a 16-bit sample and an 18-bit tap is at most 2^37 in
magnitude, and with the rounding constant it still fits 39 bits. The
accumulator's two halves add side by side, and the round stage adds the kept
carry back before it shifts. The rounding constant is added as an increment
after the first s - 1 bits of the shift, so that no full add follows the
decode of s. Both give the same number as the plain sums. A small
control word (valid, first and last group, sample index and shift) travels
with the data from stage to stage. The shift comes from ``ctl_line_cfg``
when the beat arrives, so a ``TEQ.SHIFT`` change applies to beats that arrive
after it.

For example, a line-card beat that arrives in cycle a issues its two steps in
cycles a + 1 and a + 2. The first group's products are registered at the end of
a + 2, the tree finishes at a + 6 and the second group leaves the accumulator
at a + 8. Round, shift and saturate take cycles a + 9 to a + 11, and the beat
leaves in cycle a + 13.

Tags and output
---------------

The tags of a beat are pushed into a ``gmb_fifo`` on arrival and popped when
the last sample of the beat leaves the saturate stage. The FIFO holds the beats
in flight (3 in the CPE and 6 in the line card), rounded up to 4 and 8. Each
result is written into its sample slot of the output register, and
``teq_buf_valid`` pulses for one cycle with the last one, together with the
tags. The beat is only valid during that pulse. An unused sample slot is zero.

``teq_ctl_bank_done[l]`` pulses with ``teq_buf_valid`` when a sample of the
beat has ``period_start`` and ``ev_bank`` set, for its line.

.. list-table::
   :header-rows: 1

   * - Latency
     - CPE
     - Line card
   * - ``tim_teq_valid`` to ``teq_buf_valid`` (steps + log2 M + 7)
     - 18 cycles
     - 13 cycles
   * - AFE port to ``teq_buf_valid``, with no wait for a slot
     - 20 cycles
     - 15 cycles

Coefficient banks
-----------------

Each line has two banks of 32 taps of 18 bits, in flops, stored as group and
multiplier so that a step reads a whole group by line, bank and group. The
bank of a step is the ``bank`` field of its sample's tag. The CPE can switch
banks between the two samples of a beat, so the bank is kept per sample.

The table port serves one request in the cycle it first sees it.
``teq_ctl_tbl_ack`` follows one cycle later, and a request is not served again
in the cycle of its own acknowledge. Reads return the tap sign-extended to
32 bits with the upper half of ``rdata`` zero, and ``err`` is always 0. Control
refuses writes to a bank in use, so a write changes only a bank that no sample
in flight uses.

A line that has just been disabled still has up to one beat per latency in
the pipeline, and those samples read the active bank, which firmware may now
write. ``gmb_teq_coef`` therefore keeps a countdown per line, loaded with the
latency (18 cycles in the CPE, 13 in the line card) whenever a beat of the
line arrives, and shows it as ``teq_ctl_line_busy``. Control holds a bank
write of a disabled line until the flag is clear. The timing stage forwards no
beat of a disabled line, so the flag clears within one latency of the
disable. The countdown covers the whole pipeline, although the banks are only
read in the first ``Steps`` cycles, because the interface promises that no
sample of the line is left in the TEQ when the write goes ahead.

The solver writes its taps one per cycle into a staging copy of 32 taps
(``slv_teq_tap_valid``, ``slv_teq_tap_index``, ``slv_teq_tap_value``) and then
commits the copy into a line's inactive bank in one cycle
(``slv_teq_commit``). The copy is shared by all lines, because the solver runs
one job at a time and commits it before the next job writes. The commit goes
to the bank that ``tim_ctl_status.active_bank`` does not name, and it is taken
only if ``slv_teq_commit_gen`` equals the line's generation in
``tim_ctl_status`` and the line has no ``soft_reset`` pulse in the same cycle.
The pulse check is needed because the generation steps one cycle after the
pulse. Control refuses bank switches and table writes to the inactive bank
while the line's job is in flight, so the commit never meets a table write or
a bank in use. If both came in one cycle anyway, the commit would win.

Size
----

Synthesis at the slow corner meets the 2,573 ps clock by its own estimate for
both builds.

.. list-table::
   :header-rows: 1

   * - Unit
     - CPE registers
     - Line card registers
   * - TEQ
     - 3,844
     - 9,522
   * - Timing stage
     - 260
     - 555

Most of the line card's TEQ is the banks (4,608 flops) and the delay lines
(1,984 flops).

Checkers
--------

``gmb_teq_chk`` asserts the following:

* a beat arrives only after ``teq_tim_ready`` and at least one step count
  after the previous beat, and the tag FIFO has room for it,
* every beat leaves exactly 18 (CPE) or 13 (line card) cycles after it
  arrives, with its tags unchanged and no unknown bit,
* ``teq_ctl_bank_done`` pulses exactly for the beats that carry a bank switch
  period start, at the same latency,
* every table request is acknowledged within 16 cycles, an acknowledge always
  answers a request, and the response has ``err`` clear, the upper 32 bits
  zero and a sign-extended tap.

The arithmetic is checked against a reference model in simulation, not by the
checker.
