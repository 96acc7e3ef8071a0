Formal proofs
=============

Simulation sees the framer, TEQ and FEQ and their queues only in the states
that the tests happen to reach. We therefore prove the ordering, accounting
and framing rules of the data path at reduced sizes: the common FIFO, the
framer's timing stage, the TEQ's choice of coefficient bank, the framer
buffer's write side and commit queue, the FEQ descriptor FIFO with its tag
matching, the FEQ's framing of the FFT return stream and the APB slave of the
control unit. Every proof but one is unbounded, either by property directed
reachability (PDR) or by k-induction. The exception is the line-card shape of
the TEQ's bank-done latency, which is a bounded run of 32 cycles.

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
   * - ``frm_timing``
     - ``gmb_frm_timing``, 1 line of two-sample beats (``cpe``) and 2 lines
       of one-sample beats (``lc``), N = 2 to 8 (``LOG2N_MAX`` = 3), CE and
       offset up to 3
     - k-induction, k = 6
     - proved
     - 2 s and 5 s
   * - ``teq_bank``
     - ``gmb_teq``, CPE shape (1 line, two-sample beats, 8 multipliers) and
       line-card shape (2 lines, one-sample beats, 16 multipliers)
     - k-induction, k = 24
     - proved
     - 5 s and 7 s
   * - ``teq_bank`` (``cpe_done``)
     - ``gmb_teq``, CPE shape, bank-done latency
     - PDR
     - proved
     - 83 s
   * - ``teq_bank`` (``lc_done``)
     - ``gmb_teq``, line-card shape with 1 line, bank-done latency
     - bounded, 32 cycles
     - no failure within 32 cycles of reset
     - 28 s
   * - ``frm_write``
     - ``gmb_frm_buffer_write``, 1 line of two-sample beats and 2 lines of
       one-sample beats, regions of 4 words (``LOG2N_MAX`` = 2, N = 2 and 4)
     - k-induction, k = 10
     - proved
     - 4 s and 11 s
   * - ``frm_queue``
     - ``gmb_frm_buffer_queue`` with its FIFO, 2 lines (8 entries)
     - k-induction, k = 4
     - proved
     - 1 s
   * - ``feq_desc``
     - ``gmb_feq_desc`` and ``gmb_feq_framing``, 4 descriptors, 2 lines,
       log2 N up to 10
     - k-induction, k = 4
     - proved
     - 1 s
   * - ``feq_frame``
     - ``gmb_feq_framing``, 2 lines, 4 descriptors, symbols of 256 and 512
       tones (``LOG2N_MAX`` = 10)
     - k-induction, k = 8
     - proved
     - 1 s
   * - ``ctl_apb``
     - ``gmb_ctl``, 1 and 2 lines, log2 N up to 9
     - PDR
     - proved
     - 205 s and 81 s of processor time

Run times are the processor time that SymbiYosys reports for each task on
one core, measured on a shared machine, so they vary with its load. Each set
runs as its own make job, and ``teq_bank`` and ``ctl_apb`` take the longest.
A set passes only if every task of it ends in PASS. A failed, undecided or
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
   * - ``frm_timing``
     - Every beat of an enabled line leaves once, the next cycle, with its
       own samples, and beats of other lines are popped without waiting.
     - ``a_one_beat_per_pop``, ``a_beat_samples``, ``a_drop_disabled``
   * - ``frm_timing``
     - Periods follow each other without a gap or a cut, except at a soft
       reset or a disable, and positions step by one, so every sample
       belongs to one period.
     - ``a_period_start_after_last``, ``a_position_steps``
   * - ``frm_timing``
     - A period keeps exactly N samples, from position D on, with one first
       and one last kept sample. N, the bank and the events hold for the
       whole period.
     - ``a_keep_from_discard``, ``a_kept_at_most_n``,
       ``a_last_kept_closes_n``, ``a_first_kept_once``,
       ``a_period_values_held``
   * - ``frm_timing``
     - Each pending slip, stuff, offset, bank switch and frame change takes
       effect at the next period start and only there, in the order of the
       specification, with D = CE + o + 1 for a slip and D = CE + o - 1 for
       a stuff (refused at D = 0). A soft reset cancels them. This includes
       a slip and a bank switch that meet at one period start, and a slip in
       the period that a switch opened.
     - ``a_requests_applied``, ``a_requests_match``
   * - ``teq_bank``
     - Every multiply step reads the taps of its own sample's line and bank.
     - ``a_step_bank``
   * - ``teq_bank``
     - The bank that a line reads changes only at a sample that starts a
       period.
     - ``a_bank_changes_at_period_start``
   * - ``teq_bank``
     - A solver commit writes a bank that no sample of its line in the TEQ
       still has to read.
     - ``a_commit_bank_idle``
   * - ``teq_bank``
     - ``teq_ctl_bank_done`` pulses exactly when the first sample of a
       switched period left the TEQ, its fixed latency after it came in.
     - ``a_bank_done``
   * - ``frm_write``
     - Every kept sample reaches the line stage once, in order, at most a
       cycle late.
     - ``a_stage_in_order``, ``a_stage_in_time``
   * - ``frm_write``
     - A symbol is admitted at its first kept sample exactly when its region
       has room and the queue is not full. Each pair of its samples is
       written once, to consecutive words from where the line's last
       committed symbol ended, and nothing else is written.
     - ``a_write_expected``, ``a_write_word``, ``a_open_follows``,
       ``a_free_words``
   * - ``frm_write``
     - An admitted symbol commits once, at its last sample. A refused
       symbol writes nothing, and an abandoned one is rewound.
     - ``a_commit_expected``, ``a_commit_line``
   * - ``frm_write``
     - Every refused or abandoned symbol raises exactly one drop pulse.
     - ``a_drops_counted``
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
   * - ``feq_frame``
     - A symbol is looked up, retired and started only at its first beat,
       and the beat after a TLAST is always taken as the first beat of a
       new symbol. So a missing or early TLAST, extra tones, a wrong tag or
       a lost symbol never shifts the framing of a later symbol.
     - ``a_frame_start_at_first_beat``, ``a_frame_head_after_tlast``
   * - ``feq_frame``
     - A symbol starts only after its descriptor matched, with the older
       ones retired first.
     - ``a_desc_retire_count``, ``a_desc_skip_count``
   * - ``feq_frame``
     - Every beat taken while a matched symbol runs is handed on once, as
       the tone of its own position and in order, and never past tone
       N/2 - 1. The tone at TLAST or at N/2 - 1, whichever comes first,
       closes the symbol, with the error flag for a short one.
     - ``a_frame_tone_per_beat``, ``a_frame_tone_position``,
       ``a_frame_tone_last``, ``a_issue_order``
   * - ``feq_frame``
     - ``SYM_SHORT``, ``SYM_LONG`` and ``SYM_UNMATCHED`` are raised exactly
       for those cases.
     - ``a_frame_events``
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

* ``frm_timing``: only the reduced sizes. Beats, lines, enables, commands,
  offsets and the frame configuration are free, and the configuration may
  change at any cycle.
* ``teq_bank``: the timing stage's contract, which ``frm_timing`` proves. A
  beat comes only after ``teq_tim_ready`` and carries one line, two period
  starts of a line are at least two samples apart, a line's bank changes
  only at a period start, and the status shows the bank of the line's last
  sample. A solver commit of a line comes only while no bank switch of the
  line is pending and none entered the TEQ in the last ``Latency`` cycles
  (18 in the CPE shape, 13 in the line-card shape). Control waits for
  ``teq_ctl_bank_done`` before it starts a job, and the done tasks prove that
  this pulse comes exactly ``Latency`` cycles after the switch came in.
* ``frm_write``: beats come at most every other cycle and carry one line, and
  the line card leaves the second slot empty. A line's kept samples come in
  runs of N from a first to a last kept sample, all of one size. A run is
  cut short only after the line was restarted (soft reset, or disable and
  enable), and a restart comes at most every fourth cycle, because each one
  takes a register write. Samples of the old run may trail a soft reset. The
  read side gives space back only for committed symbols of a line, oldest
  first, which the buffer's checker asserts as ``a_sent_in_order`` and
  ``a_skipped_in_order``.
* ``feq_desc``: none beyond reset. Descriptors, the FFT return stream, records
  and commands are free.
* ``feq_frame``: the FFT engine holds a beat until it is taken. The match
  result, the descriptor at the head, records, line status, commands and
  tone slots are free, so the proof covers every sequence of matched,
  unmatched, stale and unwanted symbols.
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
no match below it. In ``frm_timing`` they tie each line's state and pending
requests to what its last output sample showed. In ``frm_write`` they tie the
write and commit pointers, the held even sample and the free words to the
harness's own model of each line, and bound the owed drop pulses at two. In
``feq_frame`` they tie the tone index to the beats taken.

A tag shows a cycle late what the timing stage's request flops held when its
beat went in, so the ``frm_timing`` harness and the timing checker rebuild
those flops from the previous cycle's commands and the events of the beat
that just came out. For example, a slip requested in the cycle in which a
period's first beat goes in waits for the next period, and both the harness
and the checker expect exactly that.

Each harness was also run against planted faults in copies of the RTL. A
reversed match priority, a skip count that stops one short, a reference
admitted past the open symbol, a reference request that stays set once queued,
a refused register write that was still applied, a correlator start or a bank
switch taken from a refused write, a solver job register or ADJUST written by
a refused write, a solver job or a sequencer start taken from a refused write,
a VCXO word that follows the tracker while the line does not track, and a FIFO that does not move its read pointer on a simultaneous push
were all caught. So were, in the data path sets, a slip that is not added to
D, a last kept position that leaves out the slip or stuff, a bank switch
that a soft reset does not cancel, a bank flip taken from the pending flag
rather than from the period's event, a commit to the active TEQ bank, one
bank for both samples of a CPE beat, a bank-done pulse on every sample of a
switched period, a region room check one word short, a soft-reset abandon
that is not counted, a TLAST that leaves the framing in discard, a long
symbol that does not discard its extra tones, a discard that ends on any
beat, a skip count that stops one short and a tone index that does not step
on reference tones. Two planted faults survived and are equivalent under the
environment: a write pointer that is not rewound on soft reset, because the
next first sample rewinds it anyway, and a spill flag that ignores the first
slot, because beats are never back to back.

The new checker assertions were also seen to fire in top-level tests on
copies of the RTL with planted faults: the slip fault in ``slip_bank``, the
one-bank fault in ``slip_bank`` seeds 1 and 2, the long-symbol fault in
``fft_faults``, a write side that ignores the full queue in ``backpressure``
of both builds, and the uncounted soft-reset abandon in ``reset``. The room
check one word short was not reached by ``overrun`` or ``backpressure``.
``buffer_room`` reaches it on both builds, with a region that holds exactly
two symbols, and fails on that fault.

Not proved
----------

The read side's beat sequencing and the reference path of the framer buffer
are checked only in simulation, by ``a_region_no_overrun``,
``a_sent_was_committed`` and ``a_skipped_was_committed`` of the buffer's
checker. The FEQ's pipeline after the framing, from the tone handed on to
the demapper beat, and its record matching are likewise left to simulation
(``a_beat_matches_tone`` and ``a_beat_order``). The ``teq_bank`` proof shows
that a solver commit never meets a sample that reads its bank, given that
control follows its refusal rules. A table write by firmware to the bank in
use is allowed by the specification and is not covered. The bank-done latency
of the line-card shape is proved only for 32 cycles after reset (more than
twice its latency of 13 cycles), because PDR did not close it within ten
minutes, and we give it one line where the other tasks have two.

Solver job queue and sequencer
------------------------------

The solver is far too large for a proof with its arithmetic, so the set
``slv_queue`` proves the control around it with the arithmetic cut off. It has
three tasks, each over the unchanged RTL:

* ``queue`` takes ``gmb_slv_queue`` with four lines and an abstract engine
  that takes the head whenever it is idle, as the sequencer does, and ends
  each job after 1 to 3 cycles at a free time.
* ``seq`` takes ``gmb_slv_seq`` alone at the specification's full sizes
  (L up to 32, Nb up to 128, D up to 32, I up to 63). The outcomes of the
  scalar tests, the scalar values and the answers of the issue unit, the
  lanes, the conversion and the tap writer are free inputs, so every branch
  that data can take is open to the prover.
* ``scalar`` takes ``gmb_slv_scalar`` with the sequencer's state free.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Result
     - Run time
   * - ``queue``
     - PDR
     - proved
     - 27 s
   * - ``seq``
     - k-induction, k = 4
     - proved
     - 3 s
   * - ``scalar``
     - k-induction, k = 2
     - proved
     - 4 s

``make formal`` runs the three tasks as one set, which passes only if all of
them end in PASS.

What is proved
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Checker assertion
   * - ``queue``
     - A tracked job reaches the engine unchanged exactly when every job
       accepted before it has left, and it sits at its own place in the
       queue while it waits.
     - ``a_order_on_take``, ``a_order_on_pop``
   * - ``queue``
     - A job ends within 4 (E + 1) - 1 cycles of its acceptance when the
       engine ends every job within E cycles. The proof runs at E = 3, where
       the bound of 15 is tight (14 fails).
     - ``a_idle_engine_takes``
   * - ``queue``
     - No line has two jobs, a refused job is not queued, and ready is high
       exactly when an entry is free.
     - ``a_one_job_per_line``, ``a_refused_not_queued``,
       ``a_ready_when_room``
   * - ``seq``
     - Every step other than idle, the abort drain and the four waits (a
       pass, a scalar operation, the conversion and the taps) lasts one
       cycle.
     - ``a_one_cycle_steps``
   * - ``seq``
     - Every loop counter stays inside the count that the job sets, and
       every loop edge moves it one step towards its end: the Cholesky
       columns, the rows of Z and R_delta, the forward and back
       substitutions, the iterations, the delays and the shift attempts.
     - ``a_chol_advance``, ``a_z_advance``, ``a_rdelta_advance``,
       ``a_forward_advance``, ``a_back_advance``, ``a_iteration_advance``,
       ``a_delay_advance``, ``a_retry_advance`` and the loop bounds
   * - ``seq``
     - An aborted job ends within 42 cycles of the abort.
     - ``a_abort_drain``
   * - ``seq`` and ``scalar``
     - A Ryy pivot that fails ends the job on the next cycle, with
       ``SLV_COND``. This is the path of a silent or DC-only line.
     - ``a_singular_flag``

The checker writes each of these as concurrent SVA, so they run in the unit
testbench and in every top-level test. The checker's order property keeps its
own copy of the queue in arrival order and compares the job at every take,
which covers every job rather than one tracked job.

The job bound
~~~~~~~~~~~~~

The proof does not bound the length of a whole job in one property. A
bounded run with one tap, a one-sample window, one delay and one iteration
reached only 49 cycles in 5 minutes, and PDR on the age of a job at two of
each had not converged after 6 minutes. The
bound follows from the proved properties instead. Let W be the longest single
wait, which the issue unit, the lanes, the conversion and the tap writer
bound on their own (a pass by its words, a scalar operation by the divider's
27 cycles). Counting one cycle per step and W per wait through the state
graph, a job ends at most

  3 + 3W + 2L (12 + 8W) + D (L (3 + 2W) + 4 Nb (12 + 8W)
  + I (Nb (5 + 3W) + 5 + 4W) + 22 + 13W)

cycles after it is taken, with four shift attempts on every delay. This
count was derived by hand from the state graph and was not run through the
prover. In simulation the unit testbench checks every job against four times
the specification's cycle table plus 20,000 cycles, and the top-level tests
time out on a hang.

Environment
~~~~~~~~~~~

The queue's engine takes the head whenever it is idle and ends each job
within 3 cycles. Offers, jobs and aborts are free. The sequencer's jobs are
free within the sizes above, its neighbours answer only while it waits for
them and at any time after, and a tap writer that reports the conditioning
flag does not also commit. The induction needs a few extra invariants, which
are proved with the properties: the state and return encodings are valid, the
factorization kind is one of three, the factorization size follows its kind,
and the final flag is set in the final steps only.

A planted fault in a copy of the RTL, a Z row loop that runs one row too far,
was caught by ``a_z_row``.
