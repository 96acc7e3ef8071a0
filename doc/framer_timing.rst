Input FIFO and framer timing stage
==================================

AFE beats land in a small FIFO (``gmb_afe_fifo``) and leave it one at a time
for the timing stage (``gmb_frm_timing``). The timing stage gives every sample
of an enabled line a ``gmb_sample_tag_t`` and hands the beat to the TEQ. It is
the only place where symbol periods are counted. Everything after it, the TEQ,
the correlator, the buffer and the pilot tracker, works from the tags.

Input FIFO
----------

The FIFO is the common ``gmb_fifo`` with 8 entries. An entry holds the line
and the samples of one beat. In the CPE the line is always 0 and ``s_afe_tid``
is ignored. In the line card only sample 0 is stored, and sample slot 1 leaves
the FIFO as zero.

``s_afe_tready`` is the FIFO's own ready gated by the synchronized reset, so the
port refuses beats only in reset and when the FIFO is full. ``afe_ctl_overrun``
is high in every cycle with 8 entries in the FIFO.

The head of the FIFO is a register of its own in front of a ``gmb_fifo`` of 7
entries, so the timing stage takes its beat from flops. In the whole-build
netlist the entry select of a plain FIFO ran straight into the timing stage's
line context and period arithmetic, and that path missed the clock by 436 ps
before buffering in the line card. A beat that finds the FIFO empty is written
straight into the head register, so the FIFO still holds 8 beats and a beat
still reaches the timing stage in the cycle after it was accepted. Every port
of the FIFO behaves cycle for cycle as before.

Sizing
~~~~~~

The FIFO drains at the TEQ's pace. The TEQ takes a beat every 8 cycles in the
CPE and every 2 cycles in the line card (see the TEQ document). At the
contracted rate a line delivers one beat per 11 / 1.0002 = 10.998 cycles, so
two beats of one line are at least 10 cycles apart at the source.

* CPE: one line, a beat every 10 cycles or more, one beat served every
  8 cycles. The FIFO never holds more than one beat.
* Line card: in the worst phase all four lines deliver in four consecutive
  cycles. The TEQ serves them at cycles 1, 3, 5 and 7, so at most two beats
  wait. The next beat of any line comes 10 cycles after its previous one, by
  which time the four are gone. The TEQ is busy 8 of every 11 cycles.

A beat therefore waits fewer than 10 cycles, well inside the 32 cycles that the
interface specification allows for a request to race a period start. Eight
entries leave room for six more beats than the worst case. The bring-up bench,
with four lines at random phases between nominal and +200 ppm, never saw more
than two beats waiting.

Timing stage
------------

Pipeline
~~~~~~~~

The stage has one register. In the cycle a beat sits at the FIFO head, the
stage reads the line's state, works out the tags of its samples and the next
state, and both are registered at the clock edge that pops the FIFO. The beat
reaches the TEQ in the next cycle (``tim_teq_valid``).

The TEQ raises ``teq_tim_ready`` when it can take a beat in the next cycle. A
beat of an enabled line is popped only then. A beat of a disabled line, or of a
line the build lacks, is popped at once and goes nowhere. ``teq_tim_ready``
passes through one OR gate to the FIFO and to the enables of the state flops,
which keeps that path short.

Per-line state
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Bits
     - Meaning
   * - ``start_due``
     - 1
     - the next sample starts a period (after the last kept sample, at reset,
       soft reset or while disabled)
   * - ``started``
     - 1
     - a period has started since global reset
   * - ``pos``
     - 16
     - position of the next sample in its period
   * - ``discard``, ``last_pos``
     - 16 each
     - D and D + N - 1 of the current period
   * - ``log2n``, ``ce``
     - 5, 11
     - frame in use
   * - ``bank``
     - 1
     - active TEQ bank
   * - ``seq``, ``epoch``
     - 16, 4
     - sequence number and TEQ epoch of the current period
   * - ``events``
     - 6
     - events of the current period, copied into every tag
   * - pending slip, stuff, offset, bank switch
     - 4
     - requests waiting for the next period start
   * - pending offset value
     - 15
     - the offset to apply
   * - ``gen``
     - 4
     - generation

A line carries 116 bits of state. The position holds at most
16,384 + 1,280 + 32,767 + 1 = 50,432 samples, which fits 16 bits.

Period start
~~~~~~~~~~~~

No divide is needed. For the line at the FIFO head, we always compute the D and
D + N - 1 that a new period would get, from the line's configuration and its
pending requests, in the same order as the interface specification:

#. frame: ``log2n`` and ``ce`` from ``ctl_line_cfg``,
#. offset: D = CE + o,
#. slip: D + 1, or stuff: D - 1, refused when CE + o is zero,
#. bank switch: the active bank flips.

Both sums are a single carry-save add of CE, o, the +1 or -1 and, for the last
position, N - 1. The test for D = 0 needs no adder, since CE and o are both
zero then. A sample starts a period when ``start_due`` is set, and it then
takes these values. Otherwise it keeps the current period. A sample is kept
when ``pos >= D``, is ``first_kept`` at ``pos == D`` and ``last_kept`` at
``pos == D + N - 1``. The sample after the last kept one starts the next
period.

In the CPE the two samples of a beat are worked out in turn, so sample 1 can
open a new period right after sample 0 closed one. Both samples cannot start a
period in one beat, which assumes N of 4 or more (the specification's minimum
is 512).

The sequence number of a new period is one more than the last, except for the
first period after global reset, which is 0. The epoch increments once for a
period start that applies an offset, a bank switch or both. The generation
increments on every soft reset.

Requests and events
~~~~~~~~~~~~~~~~~~~

Command pulses from control set the pending flags in the cycle they arrive.
The new-period values are built from the flops, so a request is seen by beats
popped from the next cycle on. A slip, stuff, offset or bank switch that
arrives in the very cycle a period starts waits for the following period. This
lies inside the race window that the interface specification allows.

A soft reset is the exception, because the specification fixes the outcome
when it meets a beat. It takes effect in its own cycle: a beat of that line
popped in the same cycle gets the new generation, starts a new period and
sees no pending request. Clearing ``CTRL.ENABLE`` sets ``start_due`` in every
cycle it is low, so the first sample after the line is enabled again starts a
period.

A period start pulses ``tim_ctl_event`` for its line together with the beat
that carries it, with ``stuff_refused``, ``bank_switched``, ``offset_applied``
and ``frame_applied``. The buffer's fields are driven as zero.
``tim_ctl_status`` is read straight from the flops, except ``frame_pending``,
which compares ``ctl_line_cfg`` with the frame in use in the same cycle.

Latency
~~~~~~~

A beat accepted at the AFE port can leave the FIFO in the next cycle, and it
reaches the TEQ one cycle after that. The smallest delay from the AFE port to
``tim_teq_valid`` is 2 cycles, plus any wait for a TEQ slot.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertion
   * - ``gmb_afe_fifo_chk``
     - ready is low in reset and high whenever the FIFO is not full
   * -
     - overrun is high exactly when the FIFO is full
   * -
     - the source holds TVALID and its payload while TREADY is low
   * -
     - the FIFO never fills while every line keeps to the contract, measured
       with a leaky bucket of 10 cycles a beat and a jitter of one cycle per
       other line on the port
   * -
     - covers each fill level, and reports the largest fill at the end
   * - ``gmb_frm_timing_chk``
     - a beat goes to the TEQ only after ready, and only for an enabled line
   * -
     - a period starts after a last kept sample, at the first sample after
       reset, or after a soft reset or disable, and nowhere else
   * -
     - the position counts up by one and restarts at 0
   * -
     - bank, events, sequence, generation, epoch and frame hold within a period,
       and the bank changes only at a period start
   * -
     - a period has exactly N kept samples, with one ``first_kept`` and one
       ``last_kept``
   * -
     - at most one of slip, stuff and stuff refused in a period
   * -
     - sequence and epoch step as described above
   * -
     - the event pulses match the period starts in the tags, and the status
       follows the last tag
