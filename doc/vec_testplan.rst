Gambrel-VX test plan
====================

The top-level testbench of ``gmb_vec`` drives every port of the block with plain
SystemVerilog classes and judges what comes out against the C reference model
of the block, called over DPI-C. It was written from the interface
specification alone, without the RTL. The same sources run in the simulator
and in Verilator, so that Verilator can measure line and branch coverage.

Testbench
---------

``tb_vec`` holds the clock (388.608 MHz), the reset, the block under test with
its ports connected by name, and a cycle watchdog. The test is chosen with
``+TEST=name``, the stimulus seed with ``+SEED=n`` (the simulator's seed when
it is absent) and the watchdog limit with ``+MAX_CYCLES=n`` (2,000,000 by
default). A test prints ``GMB-RESULT PASS`` only when every check passed and
at least one check ran. A run that hits the watchdog prints
``GMB-RESULT FAIL`` and stops with an error.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``gmb_vec_tb_if.sv``
     - the block's pins
   * - ``gmb_vec_tb_util_pkg.sv``
     - seeded generator (xorshift64*), error log, cover points, register map
   * - ``gmb_vec_tb_agents_pkg.sv``
     - stream sources, ready drivers, APB master, monitor
   * - ``gmb_vec_tb_model_pkg.sv``
     - DPI-C imports of the model, the binder and the double-precision path
   * - ``gmb_vec_tb_env_pkg.sv``
     - scoreboard, environment, set-up and binder helpers
   * - ``gmb_vec_tb_tests_pkg.sv``
     - the tests
   * - ``gmb_vec_tb_flush_tests_pkg.sv``
     - the flush tests and their own monitor
   * - ``gmb_vec_tb_busy_tests_pkg.sv``
     - the tests of the upstream update's busy window, with their own monitor
   * - ``tb_vec.sv``
     - top module

Stimulus is drawn from one seeded generator and never from ``randomize()``,
which Verilator runs too slowly for bulk data.

Agents
~~~~~~

Each of ``s_us``, ``s_ds`` and ``s_err`` has a source that sends bursts of 1 to
16 transfers with random gaps, or a set pace. TVALID, once raised, holds its
transfer until it is taken. Each of ``m_us`` and ``m_ds`` has a ready driver
with random backpressure (a percentage and stalls of up to 8 cycles) that a
test can set to full rate. The APB master adds random idle cycles and random
``pprot``, and checks that a register access completes in its first access
cycle and a window access (``COEF_DATA``, ``PATTERN_DATA``, ``DIAG_*``) within
64 cycles of its setup phase. A test can also poll a register, one read every
four cycles while no other access waits. A poll read is judged by the test
and not passed to the model.

The monitor samples every port at each rising edge and judges the samples a
picosecond later, after the APB master has passed on the access of the same
edge, because the model takes an APB access before a symbol of the same
cycle. It checks the following on its own:

* no port is ready and no output is valid, nor ``irq`` high, during reset and
  the two edges after its release;
* a held output keeps TVALID and every bit of its transfer until it is taken;
* an output transfer carries no unknown bit;
* TID and TUSER stay constant within a symbol.

Scoreboard
~~~~~~~~~~

The scoreboard passes the model every input symbol at its last tone, every
report sample, the first cycle of every input stall and the first cycle
after it, every APB access at its completion, and the first cycle the ports
are live after a reset. For each
output symbol it asks the model at the first tone which line, tag and tone
count are due, and at the last tone compares every tone. Besides the model,
it keeps its own record of the input order and checks TID, TUSER and the tone
count of every output symbol against it, and a test can ask it to check that
every tone passes unchanged. Every cycle, ``irq`` is compared with the model
(the model can allow either value where the timing is free).

Events that the model cannot time itself are passed in when the testbench
sees them: the end of an upstream update (on ``irq``, with only
``IRQ_STATUS2[11]`` enabled, cleared at once), the end of a clear or a flush
(``STATUS`` read back idle), and the moment every report and APB change has
landed (the report port idle for some thousand cycles). Because the design
raises its interrupt before we see these ends, ``irq`` is not compared while
a test watches for the end of an update, a clear or a flush.

Closed loops
~~~~~~~~~~~~

The convergence tests use the model's four-line binder. Upstream, the binder
gives the FFT engine's tones of every line for a seq, with the sync points
``x_j(k,t)`` on sync sets. Downstream, the testbench hands the precoded
symbols of a sync set to the binder, which forms what each CPE receives and
the error it reports, and the testbench sends those reports on ``s_err``. The
testbench keeps its own copy of each direction's sync reference, stepped by
the set index as the specification gives it, to know which sets carry sync
points and with which count.

The residual crosstalk of a line is the power of the other lines in its output
over that of its own, summed over every eighth tone of the band. We compute it
from the coefficients read over APB and the binder's gains, with
G = (I + C) H upstream and G = diag(H)^-1 H (I + P) downstream, and print it
beside the model's figures for its own coefficients, for the double-precision
adaptation, for the first-order solution (C_ij = -H_ij / H_jj upstream,
P_ij = -H_ij / H_ii downstream) and for no canceller.

Flush record
~~~~~~~~~~~~

The flush tests judge each flush by their own record rather than by the
model, following section Flush of the interface specification. A monitor in
the test package samples the pins like the bench's own. It keeps every
symbol taken at the input, in order, notes the cycle the first tone of each
output symbol is shown on ``m_tvalid`` (taken or not), and compares every
output tone with the input tone (TDATA, TID, TUSER and TLAST). ``VEC_MASK``
stays clear, so every tone must pass unchanged. ``vec_flush_sync`` and
``vec_flush_behind`` are the exception: their sets are vectored, so the record
compares TID, TUSER and TLAST, and the scoreboard compares TDATA with the
model.

The test places the ``CTRL.FLUSH`` write itself, with no idle cycle before
its setup phase, so it knows the cycle W in which the write completes. From
there the record asks for the following:

* A symbol whose first tone was shown in or before W and whose last tone had
  not been sent is being sent. It must send every tone, and ``FLUSH_BUSY``
  must not read clear before its last tone has been sent, because the drop
  comes after it finishes.
* Every other symbol with a tone taken by W is dropped. None of its tones may
  be shown after W.
* ``FLUSH_DROP`` must grow by the number of dropped symbols, with a symbol
  that was still arriving counted once. It is read after the input has taken
  the arriving symbol's TLAST, and no earlier than 32 cycles after the read
  that showed ``FLUSH_BUSY`` clear, because the last count may come 32 cycles
  after the drop.
* ``FLUSH_DONE`` must be set in ``IRQ_STATUS2`` once ``FLUSH_BUSY`` reads
  clear. It is then cleared.
* Symbols given after the flush must come out whole and in order.

The source queue is emptied behind the symbol it is presenting when the write
completes, so at most one symbol can start after W. The input stalls from
W + 2 until the drop, so that symbol is dropped (as stored or arriving) when
its first tone was taken in W + 1, and it is a new symbol that must be sent
when its first tone was taken later. ``FLUSH_DROP`` and the output must both
agree with this.

Busy window
~~~~~~~~~~~

``vec_busy_window`` and ``vec_skip_behind`` poll ``STATUS`` over the whole of
each round and judge every sample against the sets that update in it, by the
section Adaptation of the interface specification. Their own monitor notes
every upstream symbol at the input and the output, the cycle each output tone
is sent, whether ``m_us_tready`` was high over the 15 cycles up to a symbol's
first tone, and every rise of ``irq`` (only ``IRQ_STATUS2[11]`` is enabled).
A sample is the value in the cycle its access completes.

For each complete sync set that is not skipped, UPDATE_BUSY may read 1 from
the earliest cycle the set can have left to the cycle its update end is seen
on ``irq``. The set leaves when the matrix takes its first member. That is
exactly 14 cycles before the member's first tone is shown when ``m_us_tready``
was high over those cycles. Otherwise it is no earlier than the last input
tone of the set's last member, nor than the sending of the tone 12 places
from the end of the symbol shown ahead of the member, because the matrix
reads at most 12 tones ahead of the output. One cycle of slack is given at the
rise and at the end. Every sample outside these spans must read 0, and so
must the other ``STATUS`` bits, except ``FLUSH_BUSY`` between a flush's
write and the drop. A set that a flush cuts may read 1 up to the first sample
that shows ``FLUSH_BUSY`` clear, and must read 0 after it.

The specification says when UPDATE_BUSY can be 1, not when it must be. We
read it as the update unit's state, so a sample must read 1 from the cycle
the set's last member shows its last tone (the errors are formed by then and
the walk runs) to three cycles before the end is seen, and once a sample in a
span reads 1, every later one up to that point must too.

A round also fails as not reached when no sample falls where its case lies:
while a complete set is held behind a plain symbol, while a data set or an
incomplete set leaves, after the end of an update while the set skipped
behind it is still sent, or after a flush's drop.

Tests
-----

Every test runs with random backpressure on both outputs unless it measures
the rate, with random gaps on the inputs, with the bound checkers of the RTL,
and with the model judging every output tone, register read and PSLVERR.
Symbols are 256 tones (N = 512) except where a test needs N = 8,192.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``vec_smoke``
     - Three sets pass unchanged with clear masks, then four lines are vectored
       in both directions with loaded coefficients on tones 0 to 31.
   * - ``vec_steady_us``, ``vec_steady_ds``
     - Sixteen sets of four vectored lines with every tone's coefficients
       loaded, random set offsets and band, full-scale and silent symbols
       (SAT), sets overlapping in arrival order, and upstream reference
       symbols among the members. Every tone bit for bit.
   * - ``vec_converge_us``, ``vec_converge_ds``
     - Convergence from cleared tables on the binder, sync sets every other
       set, steps of 2^-2, 40 sync sets. The residual of the design's
       coefficients must lie at least 20 dB below the raw crosstalk and within
       1 dB of the model's figure for its own coefficients.
   * - ``vec_join_leave``
     - Three lines converge upstream while line 3 passes. Line 3 is cleared
       (a ``VEC_MASK`` write during the clear is refused), joins the vectored
       mask with D adapting from zero on the diagonal alone, then joins the
       adapt mask. Its D must reach the direct path within 1 dB and the
       residual the first-order solution within 3 dB. Line 1 then leaves in
       mid-traffic.
   * - ``vec_mixed_n``
     - Line 3 at N = 512, not vectored, among three lines vectored at
       N = 8,192.
   * - ``vec_members``
     - In each direction: a complete set, a missing member closed by the
       time-out and then late, a duplicate, a wrong-size member followed by
       the right one, a member cut at 4,096 tones, a set opened by a
       wrong-size symbol that never gets a member, and closure by a stalled
       input (one line sending more sets than the buffer holds). Upstream
       reference symbols pass. All counters and interrupts.
   * - ``vec_seq_wrap``
     - Both directions from set index 0xFFE8 across the wrap to 0x0017, sync
       count from 0xFFFE across its own wrap, with the sync set of index
       0x0003 lost whole. ``SYNC_COUNT`` must equal our own count, and the
       updates match the model bit for bit.
   * - ``vec_sync_drop``
     - After 12 sync sets in each direction, a sync set closes without line 2.
       ``US_SYNC_DONE`` must not move, the sampled coefficient rows must read
       as before, ``ERR_DROP_INCOMPLETE`` must rise by the samples sent, and
       the residual must stay within 1 dB.
   * - ``vec_sync_behind``
     - Upstream only, N = 512, a band of 16 tones, ``SYNC_PERIOD`` = 1,
       ``ADAPT_MASK`` clear, D loaded on the band and ``SET_TIMEOUT`` of 3,000
       to 3,400 cycles. A complete sync set alone first. Then a sync set with
       one line missing is followed at once by a complete sync set, so the
       incomplete set closes by its time-out with the complete one stored
       behind it. Seven rounds, the missing lines drawn from the seed, two of
       them with a second incomplete set before the complete one, four with
       ``m_us_tready`` high and three under backpressure. ``UPDATE_BUSY`` must
       read clear while each incomplete set leaves. After each round
       ``US_SYNC_DONE`` must rise by one, ``US_SYNC_SKIP`` must not move,
       ``MISSING`` must count the missing lines, and every D and R of the band
       must read as our own update by the formulas of the specification gives
       them, which must also be the model's. The complete set must have been
       stored before the incomplete one left, or the round fails as not
       reached.
   * - ``vec_busy_window``
     - Upstream only, set up as ``vec_sync_behind`` with a band of 32 tones
       and ``SYNC_PERIOD`` = 2, with ``STATUS`` polled and judged as in
       section `Busy window`_. Four kinds of round, each at full rate and
       under backpressure, in an order drawn from the seed: a complete sync
       set stored behind a plain symbol (reference bit set) with
       ``m_us_tready`` held low for 200 to 600 cycles more, a complete data
       set with a complete sync set right behind it, an incomplete sync set
       alone that closes by its time-out, and two complete sync sets stored
       back to back, where the second leaves during the first one's update
       and is skipped. Last, at full rate and under backpressure, a complete
       sync set is cut by ``CTRL.FLUSH`` written 20 to 300 cycles into its
       second member, and a complete sync set given after the drop must
       update. ``US_SYNC_DONE``, ``US_SYNC_SKIP`` and ``MISSING`` must move
       as each round gives them, and the update ends seen on ``irq`` must
       match.
   * - ``vec_skip_behind``
     - Upstream only, set up as ``vec_busy_window`` with ``SYNC_PERIOD`` = 1.
       A complete sync set, a sync set without one or two lines and a
       complete sync set are stored with ``m_us_tready`` held low until the
       incomplete set has timed out. The incomplete set leaves during the
       first set's update, so it is skipped, and the last set leaves after
       that update ends, or the round fails as not reached. Six rounds, three
       at full rate and three under backpressure, the missing lines drawn
       from the seed. Each round, ``US_SYNC_DONE`` must rise by two,
       ``US_SYNC_SKIP`` by one and ``MISSING`` by the lines missing,
       ``LATE`` must not move, two update ends must be seen on ``irq``,
       ``IRQ_STATUS2[8]`` must be set, ``STATUS`` is judged as in section
       `Busy window`_, and every D and R of the band must read as our own
       two updates (the first set's, then the last set's) give them, which
       must also be the model's.
   * - ``vec_row_meet``
     - Downstream, two reports of one row, an APB write to it and a clear of
       its line at random offsets. Upstream, APB coefficient and D writes and
       a clear while the update walks the band. The rows read back must match
       the model in acceptance order. Without a clear, we also form the
       three values that the written term can end with (the write followed
       by no sample, the second or both) from our own delta of each sample,
       and the term must read as one of them. After each upstream meeting
       every D of the band is read back, because the next update is formed
       from whichever order the clear or the D write took against the
       update's own change of D.
   * - ``vec_err_queue``
     - Every set a sync set, one closed incomplete. A burst of reports that
       fills the queue (``s_err_tready`` must fall), then, once the queue has
       emptied, stale, unknown, not-adapting, incomplete and out-of-band
       samples with their interrupts enabled. Every drop reason
       must count, ``ERR_APPLIED`` plus the drops must equal the samples
       taken, and the lines' ``ERR_DROP`` must add up to the drops.
   * - ``vec_flush_reset``
     - ``FLUSH`` in each direction with symbols stored and one arriving, a
       second ``FLUSH`` while one runs, then reset in mid-traffic with the
       sources still presenting. A stream transfer must happen in the first
       cycle the ports are live, and an APB read set up in that cycle must
       complete in its first access cycle. Pass-through after reset, then
       vectoring again.
   * - ``vec_flush_tail``
     - In each direction, bursts of plain symbols of 1 to 40 tones (most of 8
       to 40) on random lines, given back to back with ``VEC_MASK`` clear.
       With ``m_tready`` high, the write completes at every offset from 20
       cycles before to 20 cycles after the last tone of a leaving symbol,
       aimed from the first tone at one tone every two cycles. Offsets that
       the design's pace moved are tried again, and every one must be
       reached. Then 60 flushes at random instants under random
       backpressure. Judged by the flush record.
   * - ``vec_flush_due``
     - In each direction, an idle block and one plain symbol at a time, of
       1, 2, 8 or 40 tones. The write completes at every offset from 3 cycles
       before to 10 cycles after the symbol's last input tone is planned to
       be taken. After each flush a new symbol must be taken and sent. Judged
       by the flush record, with the bound checkers on (an offer of the head
       in the cycle the command reaches the buffer is the case to watch).
   * - ``vec_flush_sync``
     - Upstream only, four vectored lines of the binder, band 8 to 71,
       ``SYNC_PERIOD`` = 1 and cleared tables, so every set is a sync set.
       Three cuts of a complete sync set, with the write early, midway and
       late in its first member. Then a plain symbol (reference bit set)
       ahead of a complete sync set, both stored with ``m_tready`` held low,
       and the write at every offset from 19 cycles before to the cycle of
       the plain symbol's last tone, so the first member is dropped before
       and after the matrix may have taken it. Last, two sync sets back to
       back, where the second is skipped behind the update of the first and
       is cut while its first member is sent. After each cut
       ``UPDATE_BUSY`` must read clear, ``US_SYNC_DONE`` and
       ``US_SYNC_SKIP`` must match our own count (the cut set counts only in
       ``US_SYNC_SKIP``, and only when it was skipped), as must the update
       ends seen on ``irq``, and two or three complete sync sets must each
       update. ``SYNC_INDEX`` and ``SYNC_COUNT`` must show the cut set, or
       for a first member dropped unsent either the cut set or the one
       before. Judged by the flush record and the model.
   * - ``vec_flush_behind``
     - Upstream only, set up as ``vec_flush_sync``. Three complete sync sets
       are stored with ``m_tready`` held low and ``SET_TIMEOUT`` off, and the
       write lands at a random instant while the first, a middle or the last
       member of the first or the second set is sent, each once per seed.
       Behind the drop an incomplete sync set closes by a time-out of 1,500
       to 4,000 cycles, with a complete sync set stored right behind it. In
       half of the cases the incomplete set has a new index and lacks one
       line. In the others its first lines arrived before the write and were
       dropped, and the rest come after the drop under the same index. The
       cut sets must count as section Flush gives it: the first set updates
       only when it was sent whole, and the second, always skipped behind it,
       counts in ``US_SYNC_SKIP`` only when its first member was sent. For
       the two sets behind the drop, ``US_SYNC_DONE`` must grow by exactly
       one, ``US_SYNC_SKIP`` and ``LATE`` not at all, and ``MISSING`` by the
       lines the incomplete set lacked. D and R of every line at every other
       tone of the band must then read as the model has them and must have
       moved. Judged by the flush record and the model.
   * - ``vec_regs``
     - Reset values, read/write registers, reserved bits, read-only and
       unmapped addresses, registers of the other direction, partial strobes,
       unaligned addresses, out-of-range values, the staged sync reference,
       the diagonal window, the pattern address step, clear and
       ``VEC_MASK`` refusals with ``VEC_REFUSED``, W1C and counter writes
       meeting late symbols. Every ``GMB_VEC_*`` name of the register header
       must have the value of the map, and each address is read in both
       direction blocks for the model to judge.
   * - ``vec_rate``
     - Four lines vectored in both directions at N = 8,192 with inputs at the
       CE = 0 pace (one tone per 5.5 cycles on average), upstream sync sets
       every other set with adaptation on, and APB reads of random coefficient
       rows throughout. Every output symbol must send its tones at one every
       two cycles, and the first tone of a set must leave within 64 cycles of
       the last member's last tone.
   * - ``vec_random``
     - Six phases of random masks, N, band, offsets, time-out, sync period,
       steps, decimation, pattern, pilots and coefficients, each with random
       traffic, missing members, random report samples and register writes in
       flight. The pattern is loaded over its first 512 tones in the first
       phase, because the pattern RAM is not reset and every tone of a band
       must hold a known byte.

Figures
-------

The tests print each figure as ``GMB-VEC-FIGURE name value unit``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Meaning
   * - ``residual_us``, ``residual_ds``
     - ``vec_converge_*``
     - residual crosstalk of the design's coefficients after 40 sync sets (dB)
   * - ``residual_model_*``, ``residual_double_*``
     - ``vec_converge_*``
     - the same for the model's coefficients and the double-precision adaptation
   * - ``residual_first_order_*``, ``residual_full_zf_*``, ``residual_raw_*``
     - ``vec_converge_*``
     - first-order solution, full zero forcing and no canceller
   * - ``residual_vs_first_order_*``
     - ``vec_converge_*``
     - design against the first-order solution (dB)
   * - ``sync_to_converge_us``, ``sync_to_converge_ds``
     - ``vec_converge_*``
     - sync sets until the residual stays within 1 dB of its final value
   * - ``sync_to_20db_us``, ``sync_to_20db_ds``
     - ``vec_converge_*``
     - sync sets until the residual stays 20 dB below the raw crosstalk
   * - ``residual_join_us``, ``sync_to_converge_join_us``
     - ``vec_join_leave``
     - the same after line 3 joins the adapt mask
   * - ``residual_after_drop_*``
     - ``vec_sync_drop``
     - residual four sync sets after the incomplete one
   * - ``rate_us``, ``rate_ds``
     - ``vec_rate``
     - tones per cycle over the output symbols, from first to last tone
   * - ``rate_worst_symbol_*``
     - ``vec_rate``
     - the slowest symbol
   * - ``set_latency_us``, ``set_latency_ds``
     - ``vec_rate``
     - worst cycles from the last member's last tone to the set's first tone
   * - ``apb_window_worst``
     - ``vec_rate``
     - worst window access during the run, from setup to completion (cycles)

Cover points
------------

Every test prints its cover points as ``GMB-COVER name count``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - ``us_member``, ``ds_member``, ``*_pass``, ``*_late``, ``*_size``
     - ``vec_members``, ``vec_steady_*``, ``vec_random``
   * - ``*_flushed``
     - ``vec_flush_reset``
   * - ``*_flush_being_sent``, ``*_flush_stored``, ``*_flush_arriving``,
       ``*_flush_late_sent``, ``*_flush_late_dropped``
     - ``vec_flush_tail``, ``vec_flush_due``
   * - ``us_input_stall``, ``ds_input_stall``, ``*_stall_closure``
     - ``vec_members`` and every test with backpressure
   * - ``us_sync_set``, ``ds_sync_set``, ``us_update_done``
     - the binder tests
   * - ``us_sync_cut_sent``, ``us_sync_cut_skipped``, ``us_sync_cut_taken``,
       ``us_sync_cut_untaken``
     - ``vec_flush_sync``
   * - ``us_sync_incomplete_leaving``, ``us_sync_behind_one``,
       ``us_sync_behind_two``
     - ``vec_sync_behind``
   * - ``us_busy_held_complete``, ``us_busy_data_set``,
       ``us_busy_incomplete_alone``, ``us_busy_skipped``, ``us_busy_flush_cut``
     - ``vec_busy_window``
   * - ``us_skip_behind_full_rate``, ``us_skip_behind_pressure``
     - ``vec_skip_behind``
   * - ``us_flush_behind_plain``, ``us_flush_behind_partial``,
       ``us_flush_behind_first_cut``, ``us_flush_behind_first_whole``,
       ``us_flush_behind_second_cut``
     - ``vec_flush_behind``
   * - ``sync_before_wrap``, ``sync_after_wrap``
     - ``vec_seq_wrap``
   * - ``err_verdict_0`` to ``err_verdict_4`` (applied and each drop reason)
     - ``vec_err_queue``, ``vec_random``
   * - ``err_queue_full``
     - ``vec_err_queue``
   * - ``apb_window_wait``, ``apb_during_us_update``
     - ``vec_row_meet``, ``vec_rate``
   * - ``apb_started_in_reset``, ``apb_setup_first_cycle``,
       ``us_transfer_first_cycle``, ``ds_transfer_first_cycle``,
       ``reset_in_traffic``
     - ``vec_flush_reset``
   * - ``irq_high``
     - ``vec_members``, ``vec_regs``, ``vec_random``

Results
-------

The last runs were made in the simulator from a random two-state start with
the bound checkers, as ``make test`` runs it, and in Verilator from random
initial values. Outputs in reset are judged from the second edge of a reset,
because from a random start the synchronized reset can be low from time 0 and
the flops then clear only at the first edge. Note that the two simulators get
different stimulus for one seed. The simulator passes its ``--seed`` to the
testbench, while Verilator gets ``+SEED``, and the RAMs start with other
contents in each.

The first row of the table gives the results of ``.ci/run`` on a clean clone
before ``vec_busy_window`` and ``vec_skip_behind`` were added, in the simulator
(``make test``) and in Verilator (``make coverage``). The second row gives
those two tests, run alone in both simulators with the testbench and RTL of
this commit, beside ``vec_sync_behind`` and ``vec_flush_behind`` run again on
both seeds. The whole suite and ``.ci/run`` were not run again. Without the
matrix rule that members of an incomplete sync set form no errors,
``vec_sync_behind`` and ``vec_flush_behind`` fail in every round, because the
complete sync set behind the incomplete one is skipped or an incomplete one is
counted as skipped.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator
     - Verilator
   * - every test of the block, both seeds where two are listed
     - pass
     - pass
   * - ``vec_busy_window``, ``vec_skip_behind``, ``vec_sync_behind`` and
       ``vec_flush_behind``, seeds 1 and 2
     - pass
     - pass

The simulator runs gave these figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Upstream
     - Downstream
   * - sustained rate (tones per cycle)
     - 0.500
     - 0.500
   * - set latency (cycles)
     - 24
     - 18
   * - residual crosstalk after 40 sync sets (dB)
     - -81.3
     - -78.1
   * - raw crosstalk, first-order solution (dB)
     - -49.5, -98.0
     - -51.4, -99.6
   * - sync sets to 20 dB below raw, to within 1 dB of the end
     - 28, 39
     - 7, 10
   * - worst APB window access during ``vec_rate`` (cycles)
     - 13 to 15
     -

In ``vec_busy_window`` and ``vec_skip_behind``, in both simulators,
UPDATE_BUSY first read 1 2 x ``BAND_LO`` + 2 to 5 cycles after the first
member's first tone was shown at full rate, with the set's first sync error
rather than at its leave, which the specification allows. With the output
held, it rose once the output moved on. The last 1 was read 2 to 5 cycles
before the update end was seen on ``irq``, and the walk of 32 tones took 536
to 588 cycles from the last member's last tone. A set cut by a flush last
read 1 4 to 24 cycles before the first sample that showed the drop.

Decisions
---------

Where the specification leaves a choice to the testbench, we made these:

* The watchdog counts cycles from time 0 and defaults to 2,000,000. The rate
  and mixed-size tests get 3,000,000.
* The residual figure sums crosstalk and direct power over every eighth tone
  of the band before taking their ratio, then averages that ratio over the
  lines. The specification gives no convergence target, so we ask for 20 dB
  below the raw crosstalk. We first asked for the first-order solution within
  3 dB, which the block cannot reach. Its update rounds each change, so a
  coefficient stops moving once the change falls below half an LSB, about
  2^(STEP-1) LSB from its target. At the binder's coupling of about -50 dB
  this leaves the residual near -80 dB, where the unrounded first-order
  solution reaches about -98 dB, and the figure ``residual_vs_first_order_*``
  shows that gap.
* The set latency is measured only for output symbols that waited for an
  input, which at the CE = 0 pace is the first member of every set.
* The ``STATUS`` polls of the busy-window tests are not passed to the model.
  The model places a set's leave at the output begin of its first member,
  which it learns of only when that tone is shown, so it refuses UPDATE_BUSY
  read as 1 in the 14 or more cycles before, where the specification allows
  it. The tests judge every poll against their own window instead.
* The window and snapshot registers (``COEF_DATA``, ``PATTERN_DATA``,
  ``DIAG_*``) are not read for reset values, because they show SRAM contents
  or a snapshot that reset does not define.
* A counter reaching 0xFFFF is not exercised, because it takes 65,535 events.
* In ``vec_flush_due`` the input stalls from the cycle after the write, so a
  last tone planned for two or three cycles after the write lands later
  still. Those runs are counted together as two or more cycles after. Every
  other offset, from a last tone one cycle after the write to one ten cycles
  before it, must be reached exactly for each length.
* A lone symbol's first tone is shown 17 cycles after its last input
  tone, so every flush of ``vec_flush_due`` comes before it is shown, and it
  must drop the symbol unless the symbol's first tone was taken after W + 1. A symbol being sent at the write is covered by
  ``vec_flush_tail``.
