Formal proofs
=============

Simulation sees the queues of the main path only in the states that the
tests happen to reach. We therefore prove the ordering and accounting rules
of four small pieces at reduced sizes: the common FIFO, the FEQ descriptor
FIFO with its tag matching, the framer buffer's commit queue and the APB
slave of the control unit. Every proof is unbounded, either by property
directed reachability or by k-induction, so no result below depends on a
depth of run.

Each piece has a folder in ``dv/formal`` with a harness module and its
``.sby`` file. The harness instantiates the RTL unchanged, drives every other
input freely, states the environment as assumptions and writes each property
as an assertion of one expression. The same properties are written as
concurrent SVA in the bound checkers, so they also run in every simulation.

Results
-------

.. list-table::
   :header-rows: 1

   * - Set
     - Design and size
     - Method
     - Result
     - Run time
   * - ``fifo``
     - ``gmb_fifo``, 4 bits wide, 3 and 4 entries
     - PDR
     - proved
     - 1 s each
   * - ``feq_desc``
     - ``gmb_feq_desc`` and ``gmb_feq_framing``, 4 descriptors, 2 lines,
       log2 N up to 10
     - k-induction, k = 4
     - proved
     - 1 s
   * - ``frm_queue``
     - ``gmb_frm_buffer_queue`` with its FIFO, 2 lines (8 entries)
     - k-induction, k = 4
     - proved
     - 1 s
   * - ``ctl_apb``
     - ``gmb_ctl``, 1 and 2 lines, log2 N up to 9
     - PDR
     - proved
     - 205 s and 81 s of processor time

``make formal`` (``JOBS=2``) runs the four sets in 3 min 49 s with the
machine at a load average of about 45, almost all of it in ``ctl_apb``. The
same ``lines1`` task has also finished in 87 s of processor time, so its time
varies with the machine. A set passes only if every task of it ends in PASS. A failed, undecided or
timed-out proof fails the target (``FORMAL_TIMEOUT``, 900 s by default).

Properties
----------

.. list-table::
   :header-rows: 1

   * - Set
     - Property
     - Checker assertion
   * - ``fifo``
     - The fill follows pushes, pops and flushes, stays at or below the
       depth, and sets ``in_ready`` and ``out_valid``.
     - ``a_fill_step``, ``a_fill_range``, ``a_ready_when_not_full``,
       ``a_valid_when_not_empty``
   * - ``fifo``
     - A tracked word stays inside the FIFO until it leaves, and it leaves
       with its own data after exactly the words pushed before it.
     - ``a_copy_fill``, ``a_head_in_order``
   * - ``feq_desc``
     - Every pushed descriptor leaves once, in order, and never from an
       empty FIFO.
     - ``a_desc_copy_fill``, ``a_desc_in_order``, ``a_desc_pop_not_empty``
   * - ``feq_desc``
     - Descriptors leave only while a matched symbol retires them. The first
       ``age`` of them are skipped and none of those matches the symbol's
       line and tag. The next one matches, and it is retired once.
     - ``a_desc_lookup_latched``, ``a_desc_pop_in_retire``,
       ``a_desc_retire_count``, ``a_desc_skipped_unmatched``,
       ``a_desc_retired_matches``, ``a_desc_skip_count``
   * - ``frm_queue``
     - Every data commit and every reference send enters the queue, one a
       cycle, and the queue never refuses one.
     - ``a_commit_queue_room``, ``a_queue_one_push``
   * - ``frm_queue``
     - A line's committed symbols plus its open symbol never exceed four,
       and the lines' counts add up to the queue's fill.
     - ``a_queue_count_with_open``, ``a_queue_count_sum``
   * - ``frm_queue``
     - A reference send is queued at most once, under its own line.
     - ``a_ref_push_once``, ``a_ref_push_line``
   * - ``frm_queue``
     - Each committed symbol leaves the queue once, in commit order, to be
       sent or skipped.
     - ``a_head_in_order`` of the queue's FIFO
   * - ``ctl_apb``
     - ``pready`` only in the access phase, and ``pslverr`` only with
       ``pready``.
     - ``a_pready_in_access``, ``a_pslverr_with_pready``
   * - ``ctl_apb``
     - Every transfer ends by the 20th cycle after its setup phase, and a TEQ
       bank write by the 40th (one line only, see below).
     - ``a_bounded_wait``, ``a_teq_write_wait``
   * - ``ctl_apb``
     - A refused write leaves the configuration of every line unchanged
       (framer, FEQ, correlator, solver job registers and the sequencer's
       ADJUST) and issues no command (line command, FEQ training or power
       start, correlator start, solver job offer or sequencer start). The VCXO
       word stays too, unless the line tracks and the tracker sent a word. A
       slip or stuff that the tracker asked for in the same cycle is allowed,
       and so is a correlator start, solver job or bank switch with offset that
       the line's sequencer issued. The write reaches no table unit unless that
       unit refused it itself.
     - ``a_refused_keeps_config``, ``a_refused_keeps_vcxo``,
       ``a_refused_no_command``, ``a_refused_not_forwarded``
   * - ``ctl_apb``
     - A ``SLV_CMD`` start is refused while the line's job is in flight, its
       sequence runs, BANK_PENDING or the correlator is busy. A ``TSEQ_CMD``
       start is refused in every state that the interface specification lists
       for its step range (FIRST and LAST with their defaults), and taken
       otherwise, after which the sequence runs. While a sequence runs, the
       writes it owns are refused, and with LAST at AVERAGE or later also
       ``FRAME``, ``LOAD_SWAP``, ``FEQ_TRAIN`` and the FEQ and reference
       commands.
     - ``a_slv_start_refused``, ``a_tseq_start_refused``,
       ``a_tseq_start_taken``, ``a_tseq_holds_firmware``,
       ``a_tseq_late_holds_firmware``
   * - ``ctl_apb``
     - A TEQ bank write is refused while BANK_PENDING, to the active bank of
       an enabled line, and to the inactive bank while the line's job is in
       flight or its sequence runs. A write to a disabled line reaches the TEQ
       only when ``teq_ctl_line_busy`` of the line is clear.
     - ``a_teq_write_legal``, ``a_teq_write_after_drain``

The 40-cycle bound of a TEQ bank write, which a disabled line can hold while
its samples drain, is proved at one line. At two lines the harness leaves TEQ
bank writes out of ``a_bounded_wait`` (``HOLD_WAIT`` = 0), because with the
bound the proof took over three minutes of processor time on a busy machine,
and the 20-cycle bound of every other transfer is still proved there. The
simulation twin checks the 40 cycles in every build.

The bound of 20 cycles is tight within one cycle. With the table units taking
their full 16 cycles to acknowledge, the proof still holds at 19 cycles and
fails at 18. The checker's version of ``a_refused_not_forwarded`` is stricter
than the proof's, because no unit other than the tracker refuses a write in
the tests. The checker's versions of the other refusal properties look at the
framer's configuration and line commands only, and its VCXO check skips lines
that track. The checker takes a bank switch and an offset in the same cycle as
the sequencer's, whereas the proof looks at the sequencer's own command. The
proof covers the FEQ, correlator, solver and sequencer as well.

The solver job registers, ADJUST, the sequencer's busy flag and its commands
have no ports on ``gmb_ctl``, so the harness reads them by hierarchical
reference, mostly through ``line_view``, the line state that ``gmb_ctl``
keeps for the checker. The refusal properties compare each verdict with the
rule written out from the interface specification, not with the RTL's own
refusal signals. In the checker the TEQ bank refusals are checked on the
forwarded request (``a_teq_write_legal``), and the proof checks the
``pslverr`` of the first access cycle (``a_teq_write_refused``). The job registers are compared as the job
that the line would offer, with the generation masked, because the generation
follows the framer's status and not a register.

Environment
-----------

Every harness starts in reset and may assert reset again at any cycle. The
assumptions are the contracts of the neighbouring units:

* ``feq_desc``: none beyond reset. Descriptors, the FFT return stream, records
  and commands are free.
* ``frm_queue``: the write side opens a symbol only on a sample and only when
  ``que_wr_full`` is low, commits only an open symbol, and a soft reset
  abandons the open symbol. The read side pops only a valid head, which the
  buffer's checker asserts as ``a_queue_pop_valid``. Control sends no second
  reference while one is pending, which its own refusal rule guarantees.
* ``ctl_apb``: the APB master keeps the protocol and holds its address, data
  and strobes through the access phase, and starts no transfer in reset.
  Each of the eight table units acknowledges its own request once, within 16
  cycles, and any of them may set ``err``. The tracker never asks for a slip
  and a stuff of one line in the same cycle. A line's
  ``teq_ctl_line_busy`` rises only two cycles after the line was enabled,
  because the timing stage forwards beats of enabled lines only, and stays
  set for at most 18 cycles while the line is disabled. Its slope, VCXO words, strobes
  and lock events are free, as are the FEQ's and correlator's status, events
  and busy flags. The solver takes a job whenever its ready is high, refuses
  only the job that it takes in the same cycle, and signals done only for a
  line whose job it holds, with any result.

The k-induction proofs need a few extra invariants, which are proved along
with the properties. They tie each line's count to the entries of that line
between the read pointer and the fill, place the tracked descriptor at its
slot, and, while descriptors are retired, place the match at ``skip_q`` with
no match below it.

Each harness was also run against planted faults in copies of the RTL. A
reversed match priority, a skip count that stops one short, a reference
admitted past the open symbol, a reference request that stays set once queued,
a refused register write that was still applied, a correlator start or a bank
switch taken from a refused write, a solver job register or ADJUST written by
a refused write, a solver job or a sequencer start taken from a refused write,
a VCXO word that follows the tracker while the line does not track, and a FIFO that does not move its read pointer on a simultaneous push
were all caught.

Not proved
----------

The write side of the framer buffer (region pointers and whole-symbol
admission) and the read side's beat sequencing are checked only in
simulation, by ``a_region_no_overrun``, ``a_write_needs_open``,
``a_sent_was_committed`` and ``a_skipped_was_committed`` of the buffer's
checker. The FEQ's tone framing after the match (short, long and discarded
symbols) and its record matching are likewise left to simulation.
