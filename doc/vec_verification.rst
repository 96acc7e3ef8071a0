Gambrel-VX verification
=======================

Reference model
---------------

The vectoring block is checked against one transaction-level C model written
from the Gambrel-VX interface specification alone. The testbench calls it over
DPI-C (``dv/vec/model/gmb_vec_model.h``), once per APB transfer, input symbol,
output symbol and report sample, each with the cycle in which it happened. The
model keeps every register, table, window, counter and interrupt status bit,
the buffer order of both directions, the open sets, the sync references, the
downstream sync table and both coefficient stores, and from these it gives the
expected response of every call.

We made the model transaction-level because the specification fixes what
leaves the block but leaves much of the timing free. Where an outcome depends
on a timing the specification does not state, the model keeps every outcome
that is allowed, and the testbench passes what it saw so that the model can
check it against that list and then go on from what the design did. Four
cases need this:

* A coefficient row changed by an update, a clear or an APB write can be read
  by the matrix or the window before or after the change lands. Every stored
  row keeps its recent versions, each with the earliest and latest cycle at
  which it can land. A tone is accepted when it matches the output computed
  with any version that can be visible while the tone is read, and the match
  then decides the SAT count and, upstream, the sync error of that tone.
  A row whose contents the model does not know (never cleared or written
  since power-up) is not checked, and its clamps count as possible SAT
  events.
* Counters, interrupt status bits and ``STATUS`` can lag their events by a few
  cycles. A read must lie between the count of events at least 64 cycles old
  and the count of all events so far. Report samples wait in the report queue
  for a time the testbench cannot see, so their counts and status bits are
  only sure once the testbench has declared the reports settled.
* Refusals whose cause ends at a time the model cannot see, such as a clear
  command or a ``VEC_MASK`` write while a clear may just have finished, accept
  both answers once the clear has run for 4,096 cycles, and the model adopts
  the one seen.
* The matrix takes a symbol and gives storage back at times seen only
  indirectly at the ports. The model works out a window for each from the
  output (see `Storage and the matrix's timing`_), and where a stall closure
  or a flush depends on a time inside it, it accepts both outcomes.

Calls
~~~~~

Every call is made in the order the testbench observes the events. In one
cycle, an APB transfer is passed before a symbol, a stall or a report sample,
and an output begin before a report sample, which follows the rule that a
sample is judged after the table entry of a leaving sync set is written.

.. list-table::
   :header-rows: 1

   * - Function
     - When the testbench calls it
     - What it returns
   * - ``gmb_vec_m_reset``
     - first cycle after reset in which the ports take transfers
     -
   * - ``gmb_vec_m_apb``
     - the access cycle of every transfer, with its setup cycle and the
       PRDATA and PSLVERR seen
     - 0 when the response is allowed, with the model's first choice
   * - ``gmb_vec_m_in_symbol``
     - the last tone of every input symbol, with its first and last cycles
     - member, pass, late, size or flushed
   * - ``gmb_vec_m_in_stall``
     - the first cycle of every run of TVALID with TREADY low, with the tones
       of the same direction's output symbol sent so far and the cycle its
       last tone was shown
     - whether the head's set closed
   * - ``gmb_vec_m_in_stall_end``
     - the first cycle after such a run
     -
   * - ``gmb_vec_m_out_begin``
     - the first cycle in which the first tone of an output symbol is shown,
       taken or not
     - line, TUSER and tone count expected
   * - ``gmb_vec_m_out_end``
     - the last tone of every output symbol, with every TDATA seen, the cycle
       each tone was sent and the cycle the last tone was first shown
     - the number of tones that match no allowed value
   * - ``gmb_vec_m_err_sample``
     - every sample taken on ``s_err``
     - applied, or the drop rule
   * - ``gmb_vec_m_event``
     - update done, clear done, flush done, or coefficient changes settled
     - 0 when an operation of that kind was running
   * - ``gmb_vec_m_irq``
     - any cycle
     - 0, 1, or 2 when either level is allowed

Storage and the matrix's timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification ties two internal events to the ports. A set leaves when
the matrix takes its first member, at the latest 14 cycles before that
member's first tone is shown. Storage comes back 3 cycles after the matrix
reads the last tone that frees it, which for a member is the last tone of
the last member of its set. The model places each from what the output
shows, using these facts about the matrix: it takes the next symbol no
earlier than its last read of the current one, reads one tone every two
cycles, reads at most 12 tones ahead of the output, and a tone read in
cycle t is shown in cycle t + 12 at the earliest.

For every stored symbol the model keeps a window in which its storage can
come back. The window opens 3 cycles after the earliest possible read, which
is after the send of the tone 12 places before the freeing tone, and never
less than two cycles per tone after the symbol arrived. It closes 9 cycles
before the freeing tone is shown, with 4 cycles more because a line gives
back one symbol per cycle. A line's area comes back oldest first. For the
16 symbol places the model counts a place as surely held up to its own
window and possibly held up to the windows of the older symbols of its line,
so both readings of the order are accepted. For example, with four lines
at N = 8,192 a member of line 0 that has been sent still fills half of
line 0's area while the member of line 3 is read. A symbol of line 0 that
arrives behind one more member of line 0 then stalls, and the stall closes
the head's set, as in ``vec_random`` seed 2.

A stall is judged against the head at its first cycle, and again at each
output begin while it goes on, because the head then moves on to the next
symbol. The new head is surely the head from the latest take of the symbol
that begins (14 cycles before it is shown) until that symbol's last read,
and possibly from the cycle after its last input tone. When the stall
covers a cycle in which the new head is surely the head and the room is
surely full, a new head that is a member of an open set closes its set. When
the stall only overlaps the possible window and the room may be full, both
outcomes are accepted. For example, in ``vec_flush_reset`` seed 1 all 16
places are held, the stall closes the head's set, and once its single member
begins the next head's set closes too, while the input still stalls.

A set leaves in the model at the latest cycle, 14 cycles before its first
member is shown. A ``SYNC_COUNT`` commit after that cycle came after the
leave, so the set steps from the reference before the commit, and the commit
then stands. A ``SYNC_*`` read while the oldest symbol not yet shown is the
first member of a set that has closed also accepts the reference as that set
would leave it.

A flush drops every symbol not shown by the cycle of the ``CTRL`` write,
exactly. The input stalls from the second cycle after the write until the
drop, so a symbol with a tone taken after that cycle tells the model that the
drop has come, and the model drops there if the testbench has not yet
reported the end. Only a symbol whose first tone was taken by the cycle after
the write is flushed on arrival, and a symbol that begins later is a new one,
even when ``FLUSH_BUSY`` had not yet been seen clear. Any symbol that starts to show after that cycle is a fault, and so
is any ``FLUSH_DROP`` count other than the symbols stored plus the one that
was arriving. The oldest symbol not shown may still be the first member of a
set the matrix had taken, when its set had closed and it had arrived whole.
The model then keeps both outcomes for the reference and the downstream sync
table. A ``SYNC_INDEX``, ``SYNC_PHASE`` or ``SYNC_COUNT`` read that tells them
apart settles them, and a later set that leaves gives the reference the
same value in both. A report sample whose verdict differs between them counts
as possible in both verdicts and leaves the rows it may change unknown.
Upstream neither outcome makes an update or counts in ``US_SYNC_DONE`` or
``US_SYNC_SKIP``, and a sync set that loses a member to a flush after it left
makes no update and no longer holds back later sets.

Some meetings are still judged at the model's own instant and would need
both outcomes if a test made them. A symbol of an older index that arrives
between the take of a complete set and 14 cycles before that set shows is
judged as if the set had not left. A ``SYNC_COUNT`` commit in the few cycles
in which a set may be leaving is taken as first. A report sample taken while
its sync set may be leaving is judged in the order the testbench sees it.
The tests make none of these meetings.

Events the model cannot time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model cannot see when the upstream update, a clear or a flush ends, so
the testbench passes the cycle in which it observes each of them (an interrupt
status bit, a counter or ``STATUS``). A flush end that the input has already
shown (see above) is accepted as well. Where the testbench passes no update
end, a read of ``STATUS``, ``US_SYNC_DONE`` or ``IRQ_STATUS2`` that shows it
is taken as the end. A sync set that leaves before the model knows the end is
judged as skipped, so a test whose sync sets come close together must watch
the update's interrupt. Downstream report samples land in the
store at times the specification does not bound, so a sample's changes stay
pending until the testbench declares them settled, for example after
``s_err`` has been idle for a while. Until then the outputs that read a
pending row accept either version.

Besides the responses it checks, the model reports faults of its own, such as
a symbol shown after a flush or an update that ends too early, as lines that
begin with ``VEC MODEL``. The testbench fails the test when there is any.

With ``GMB_VEC_MODEL_TRACE`` set in the environment, the model prints every
symbol verdict, stall decision, output start and set leaving with the number
of open sets,
which is usually the quickest way to see where the design and the model part.
``GMB_VEC_MODEL_TRACE_TONE=k`` adds, for tone k, every upstream update (D,
reciprocal and other orders of each line, then each row's error, value before
and after, and other orders), every change of D and every upstream output
tone with whether it matched.

Arrays are fixed-size ``int`` arrays of 4,096 entries (``input int re[4096]``),
which both simulators pass as plain C pointers, as in the equalizer's model.
Cycles are ``longint``.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification is silent on a few points. The model takes these readings,
and a test that reaches one of them should be read with it in mind.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - time-out cycle
     - a set opened in cycle o closes in cycle o + ``SET_TIMEOUT``, with the
       register read live, and a member whose last tone falls in that cycle is
       still taken
   * - vectored line
     - a symbol whose set is open is judged by the vectored mask the set
       captured, as the membership rule says. A line that leaves
       ``VEC_MASK`` still joins the sets opened before, and a line that joins
       is neither a member nor counted in them. Any other symbol is judged by
       the ``VEC_MASK`` in force at its first tone
   * - late and wrong size at once
     - counted in ``LATE`` only, but a cut symbol always counts once in
       ``SIZE``, late or not
   * - last closed set
     - the newest index, in half-range order, of the sets that closed or
       left, forgotten by a flush. A complete set that has not left does not
       count
   * - buffer room
     - as in `Storage and the matrix's timing`_, and a set holds its table
       entry while it is open
   * - incomplete upstream sync set
     - makes no update and does not make the update busy, but is counted in
       ``US_SYNC_SKIP`` when it leaves while an update runs
   * - upstream update tones
     - tones k run from ``BAND_LO`` to the lower of ``BAND_HI`` and N/2 - 1,
       and C_ij is updated only for i in both the adapt and vectored masks
   * - live tables
     - the pattern, the pilots, ``PILOT_LOG2`` and ``SYNC_SCALE`` are read
       when the upstream update is formed and when a downstream sample arrives
   * - tables never written
     - an update or a report sample at a tone whose pattern byte, or upstream
       whose D, was never written or cleared since power-up makes the rows it
       changes unknown, so they are not checked until they are written or
       cleared again
   * - ``STEP`` downstream
     - the DSTEP field may read as written or as 0
   * - upstream update end
     - may come once the set's last member has been shown, before its last
       tones are sent, because the matrix forms the errors as it reads. The
       model forms the update when that member ends, and lands it by the end
       it was given
   * - sync set that lost a member to a flush after it left
     - makes no update and does not keep the update unit busy, as for a set
       whose taken first member was dropped
   * - ``SYNC_PERIOD`` of 0
     - every ``SYNC_COUNT`` commit is refused, because no phase is below 0
   * - duplicate sync counts
     - a report sample is judged against the newest table entry of its count

Changes that meet on one row are kept in every acceptance order the
specification allows. While an update, a clear or a report sample may still be
landing on a row, a later change of that row (an APB write, or a change of
another group) can have been accepted ahead of it. The model applies the
changes in the order it learns of them, and beside that row keeps up to four
other outcomes, one for each place the later change could take among those
still landing, never ahead of a change of its own group. A window read or an
output tone that matches only one of them makes the model adopt it. A window
read shows one term only, so the other outcomes that agree on that term stay
possible and those that differ are dropped. The
direct-path store is handled the same way, through ``DIAG_D_RE`` reads. An
upstream update is still computed from the model's own order of the direct
path and the sync errors use the newest estimate, so a test that lets a D
write or a clear meet an update should read that D back before the next sync
set. For example, a clear of line 3 that overtakes a running update at tone
201 leaves D_3(201) at the update's change alone, where the model's own order
(update, then clear) leaves 0. The next update then forms C_i3(201) with a
valid reciprocal in the design and none in the model. The model keeps both
outcomes of the meeting itself, one line's D at a time, but not every mix of
them in the updates that follow, so only the read-back tells them apart.

Double path and binder
~~~~~~~~~~~~~~~~~~~~~~

The double-precision path takes the same errors and set configuration as the
fixed-point stores and keeps C, P and D unrounded, with R = 1/D computed
exactly. The difference between ``gmb_vec_m_coef`` and ``gmb_vec_d_coef``
is the accumulated rounding of the fixed-point update.

The binder model (``gmb_vec_binder.c``) is a per-tone frequency-domain channel
of four lines for each direction. The direct path loses 40 dB per unit length
at the top tone, growing with the square root of frequency, over lengths
drawn from 0.3 to 1.0, and FEXT grows in proportion to frequency from a
coupling given in dB at the top tone, with random phases drawn from the
seed. Upstream it makes the FFT engine's 32-bit tones of any line and seq,
data or sync, with x_j = p_j(t mod T) v_j(k) times 2 to the upstream scale.
Downstream it takes the precoded symbols seen on ``m_ds``, forms the CPE
points after an FEQ that divides by the direct path, and packs their errors
as ``s_err`` samples. The pilots are Walsh-Hadamard rows 0 to 3 and the
pattern is drawn from the seed, and the testbench loads both into the block.

``gmb_vec_ch_residual`` gives the crosstalk left on a line, against its direct
path, over a band of tones, for the model's coefficients, none, the double
path, first-order zero forcing (C_ij = -H_ij / H_jj upstream, P_ij = -H_ij /
H_ii downstream) and full zero forcing (the inverse of the channel of the
vectored lines, scaled to a unit diagonal).

Model checks
~~~~~~~~~~~~

``make model-check`` runs two checks of the model itself.

.. list-table::
   :header-rows: 1

   * - Check
     - What it compares
     - Result
   * - ``vec_selftest``
     - the reciprocal against a 128-bit evaluation of its definition on
       200,000 values and against long double 1/D; the matrix of both
       directions, with saturation, against a 128-bit direct computation; the
       sync phase and count over 3,000 sets across the seq wrap against a
       count one index at a time; line clears of rows and columns; the four
       report drop rules and the precoder update; the upstream sync errors,
       canceller and direct-path update against a direct computation;
       membership, lateness against sets that left, time-out, flush, both
       outcomes of a flush that may drop a taken set, a flush drop learned
       from the input, stall closures from the storage windows and of the
       next head while a stall goes on, register reads and sync skip
     - passed, 853,290 checks in 0.8 s
   * - ``vec_zf``
     - the binder's first-order and full zero-forcing solutions and residuals
       against NumPy for two seeds and two masks, and the double path run in
       a closed loop on the binder against NumPy's full zero forcing
     - passed in 19 s
   * - DPI smoke run
     - a small testbench calling the model in the simulator and in Verilator
     - both passed

The worst relative error of the reciprocal is 1.3 x 10^-4 (squared, 1.8 x
10^-8), as expected from its 15-bit normalized operand. With a step of 2^-3,
the double path converges upstream to full zero forcing within 4 x 10^-9
after 300 sync sets of diagonal adaptation and 300 of full adaptation, and
the residual crosstalk falls below -220 dB. Downstream it settles 54 to 77 dB
below the direct path, 14 to 29 dB under first-order zero forcing. It stays
above full zero forcing because the CPE's FEQ divides by the direct path
alone, so the residual error of the diagonal enters every error report. At a
step of 2^-2 and FEXT of -15 dB the upstream loop diverges, so that step is
too large for such a binder.
