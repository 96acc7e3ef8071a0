Control unit
============

The control unit (``gmb_ctl``) is where firmware meets the block. It holds the
APB4 slave, the per-line and global registers, the table windows, the
interrupt logic and the source of the timing records. It also passes the pilot
tracker's requests, slope and VCXO word on while a line tracks. Every refusal
listed in the interface specification is decided here, before anything
reaches a unit, so the framer, TEQ, FEQ and correlator only ever see commands
and table accesses that they must carry out. The tracker's register window is
the one exception, because the tracker checks its own words and values.

The unit is split into small modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``gmb_ctl_apb``
     - APB protocol, address decode, response multiplexer
   * - ``gmb_ctl_line``
     - one line's registers, commands, tracker requests, pending flags,
       interrupts, counters
   * - ``gmb_ctl_train``
     - one line's FEQ adaptation, error power and training registers and its
       correlation job registers, with their refusals and busy flags
   * - ``gmb_ctl_slv``
     - one line's solver job and result registers, its job offer and busy
       flag
   * - ``gmb_ctl_seq``
     - one line's training sequencer registers, the start refusals and the
       per-step interrupts
   * - ``gmb_ctl_tseq``
     - one line's training sequencer state machine
   * - ``gmb_ctl_slv_port``
     - the solver job port shared by the lines
   * - ``gmb_ctl_global``
     - ``ID``, ``BUILD``, ``SCRATCH``, global interrupts and counters, ``irq``
   * - ``gmb_ctl_tbl``
     - table router with the coefficient snapshot and staging registers
   * - ``gmb_ctl_rec``
     - timing record source, fed with each line's slope
   * - ``gmb_ctl_pending``, ``gmb_ctl_irq``, ``gmb_ctl_counter``
     - pending flag, W1C status with enable, saturating counter

Decode and wait states
----------------------

We decode the address in the setup phase and capture the decoded access,
``pwdata`` and ``pstrb`` in flops. The access phase then works from flops
only, which keeps the APB inputs off the long paths and gives every response
output a flop origin. Decoding sorts an access into one of four kinds:
line register, global register, table, or unmapped. Unaligned addresses,
lines the build does not have, holes in the map and table words past the
build's size are all unmapped.

.. list-table:: Access phase length
   :header-rows: 1

   * - Kind
     - ``pready``
   * - register, unmapped
     - first access cycle
   * - word 1 read or word 0 write of a two-word entry, refused table write
     - first access cycle
   * - other table access
     - cycle after the owning unit's ack

A table access takes three cycles of our own on top of the unit's ack time.
For example, with the setup phase in cycle 0, the access is judged and the
request registered in cycle 1, and ``ctl_X_tbl_valid`` is high from cycle 2. A
unit that takes its full 16 cycles acks in cycle 18, and ``pready`` is high in
cycle 19, inside the 20 cycles that the specification allows.

A transfer whose setup phase falls in reset is captured in the first cycle out
of reset and completes one cycle later than usual. ``pready`` is low for as
long as reset is asserted.

Register writes and refusals
----------------------------

A register write takes effect at the end of its access cycle. Byte strobes are
applied to the old value first, and any range check looks at the merged value.
``pslverr`` is raised, and the write has no effect, in these cases:

.. list-table::
   :header-rows: 1

   * - Register
     - Refused when
     - Inputs used
   * - ``CMD``
     - ``pstrb`` not 4'b1111, or (without SOFT_RESET) SLIP and STUFF
       together, SLIP or STUFF while either is pending, while the
       correlator is busy or while TRACK is set, BANK_SWITCH while
       BANK_PENDING or while the solver hold is set, REF_SEND while
       REF_PENDING, TRAIN_START together with EPOWER_START, TRAIN_START or
       EPOWER_START while TRAIN_BUSY or EPOWER_BUSY
     - ``tim_ctl_status``, ``tim_ctl_event``, ``teq_ctl_bank_done``,
       ``buf_ctl_ref_pending``, ``feq_ctl_status``, ``cor_ctl_busy`` and our
       own flags
   * - ``OFFSET``
     - ``pstrb`` not 4'b1111, OFFSET_PENDING, the correlator busy, or the
       training sequence running
     - ``tim_ctl_status.offset_pending``, ``cor_ctl_busy`` and our own flags
   * - ``LOAD_SWAP``
     - ``pstrb`` not 4'b1111, or LOAD_ARMED
     - ``feq_ctl_load_armed`` and our own flag
   * - ``FRAME``
     - LOG2N outside 9 to log2 N_max, CE above 1,280, or the correlator busy
     - register value, ``cor_ctl_busy`` and our own flag
   * - ``FEQ_TRAIN``, ``FEQ_SCALE``
     - TRAIN_BUSY
     - ``feq_ctl_status.train_busy`` and our own flag
   * - ``FEQ_EPOWER``
     - EPOWER_BUSY
     - ``feq_ctl_status.epower_busy`` and our own flag
   * - ``COR_CFG0``
     - TAPS outside 8 to 32, WINDOW outside 1 to 128, DELAYS outside 1 to
       32, or the correlator busy
     - register value, ``cor_ctl_busy`` and our own flag
   * - ``COR_CFG1``
     - the correlator busy
     - ``cor_ctl_busy`` and our own flag
   * - ``COR_CMD``
     - ``pstrb`` not 4'b1111, or the solver hold set
     - our own flags
   * - ``SLV_CFG0``, ``SLV_CFG1``
     - a field out of range, or the solver hold set
     - register value and our own flags
   * - ``SLV_EXP0``, ``SLV_EXP1``, ``TSEQ_CFG``
     - the solver hold set
     - our own flags
   * - ``SLV_CMD``
     - ``pstrb`` not 4'b1111, or START with the solver hold, BANK_PENDING or
       the correlator busy
     - our own flags
   * - ``TSEQ_CMD``
     - ``pstrb`` not 4'b1111, or START with the solver hold, BANK_PENDING,
       OFFSET_PENDING, the correlator busy or ENABLE clear
     - our own flags
   * - ``VCXO``
     - TRACK set
     - our own ``CTRL``
   * - read-only registers
     - always
     - none

Bits outside a register's fields are ignored on writes and read as zero. In
particular, ``OFFSET`` takes bits [14:0] and ignores the rest. A soft reset
is never refused for its content, and the other bits of its write are
dropped. ``LOAD_SWAP`` reads back the last accepted target.

The training registers of a line (``FEQ_ADAPT`` to ``FEQ_TRAIN_STATUS`` and
``COR_CFG0`` to ``COR_STATUS``) and the TRAIN_START and EPOWER_START bits of
``CMD`` are judged in ``gmb_ctl_train``. The line block passes it every write
and ORs its verdict into its own. A ``CMD`` write that carries SLIP and
TRAIN_START while a slip is pending is therefore refused as a whole, and
neither command goes out.

Pending flags
~~~~~~~~~~~~~

The units set their own pending flags from our command pulse, which leaves one
cycle after the accepted write, and show them a cycle or two later still. The
next APB access can arrive in that gap, so each line keeps flags of its own.
A flag is set by the accepted command and cleared when the unit's flag
appears, when the line is soft-reset, or four cycles after the pulse,
whichever comes first. STATUS and the refusals use the OR of our flag and the
unit's. The four-cycle limit also covers a unit that applies a command at once
and never shows it as pending. Units must show a command's pending flag within
three cycles of the pulse, or have applied it by then.

TRAIN_BUSY, EPOWER_BUSY and the correlator's busy flag (``COR_STATUS.BUSY``)
are built the same way from ``CMD.TRAIN_START``, ``CMD.EPOWER_START`` and
``COR_CMD.START`` with ``feq_ctl_status`` and ``cor_ctl_busy``. The correlator
shows busy two cycles after our start pulse, so our own flag is what refuses
a slip written right after a start. The correlator's busy flag is the hold on
sample timing: while it is set, slips, stuffs, offsets and frame changes are
refused so that no pass sees its samples move.

The solver hold of a line is the OR of its job in flight (``SLV_STATUS.BUSY``)
and its running training sequence. It refuses correlation restarts,
correlation table writes, bank switches, writes to the inactive TEQ bank and
changes of the job registers. The job flag is entirely ours, since the solver
reports no busy of its own. It is set by the accepted start, one cycle before
the offer leaves, and cleared by the solver's done pulse for the line.

BANK_PENDING lasts longer than the timing stage's own ``bank_pending``, because
the samples computed with the old bank are still in the TEQ after the period
start. We keep two flags. The first runs from the accepted command to the
timing stage's ``bank_switched`` event and is dropped by a soft reset. The
second runs from ``bank_switched`` to ``teq_ctl_bank_done`` and is kept through
a soft reset, because the switching sample is then already in the TEQ
pipeline. BANK_PENDING is the OR of both and of the timing stage's flag.

Tracker requests
~~~~~~~~~~~~~~~~

While TRACK is set, the tracker owns the line's slips and stuffs, and
firmware's SLIP and STUFF are refused. A ``trk_ctl_slip`` or ``trk_ctl_stuff``
pulse is judged in the cycle it arrives, against the same flags as a
firmware request: it goes ahead only if no slip or stuff is pending (our flag
or the timing stage's), the correlator is not busy and no soft reset is
accepted in that cycle. An accepted request leaves on ``ctl_line_cmd`` in the
next cycle, exactly as a ``CMD`` write would, and sets our pending flag. Any
other request is dropped, and we keep no record of it.

The tracker keeps each request pending until the period start where it should
apply shows a slip, a stuff or a refused stuff, and gives up on it at the
period start after that one (see the pilot tracker document, section "Slip
and stuff requests"). A request dropped because a firmware slip or stuff was
already pending is cleared by that command's event if it shows where ours
should have applied, and one period later otherwise. A request dropped for
the correlator's hold is forgotten in the same way, and the tracker may then
ask again. During a long
correlation job it keeps asking about every third symbol while its timing is
off by more than half a sample, and we drop each of those requests, so the
window stays still for the job's passes.

A tracker request may meet a firmware ``CMD`` or ``OFFSET`` write that is
accepted in the same cycle. Both then leave in one pulse, as if they had been
written together, which the timing stage already handles (a slip with a bank
switch, for example).

Commands and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ctl_line_cmd`` carries one-cycle pulses from flops. The offset and the swap
target are valid with their pulses and hold their value in between.
``ctl_line_cfg`` is wired straight from the register flops, so a new value is
seen by the units in the cycle after the write. ``ctl_feq_cmd`` and
``ctl_cor_start`` are pulses from flops like ``ctl_line_cmd``, and
``ctl_feq_cfg`` and ``ctl_cor_cfg`` come straight from their registers.

Table router
------------

The router serves one access at a time, which is all APB can offer. A table
write is refused with ``pslverr`` in its first access cycle when:

.. list-table::
   :header-rows: 1

   * - Table
     - Refused when
   * - ``teq``
     - BANK_PENDING, or the line is enabled and the bank is the active one
       (``tim_ctl_status.active_bank``), or the solver hold is set and the bank
       is the inactive one
   * - ``fload``
     - the bank is the active one (``feq_ctl_load_bank``) and the line is
       enabled, or the bank is the inactive one and LOAD_ARMED
   * - ``fcoef``
     - ``CTRL.ADAPT`` or COEF_BUSY is set (word 0 and word 1 alike)
   * - ``facc``
     - always, the window is read-only
   * - ``ref``
     - REF_PENDING
   * - ``cor``
     - the correlator is busy, or the solver hold is set (word 0 and word 1
       alike)
   * - ``trk``
     - none here. The tracker answers a refused access with ``err``, which
       completes the transfer with ``pslverr`` in the cycle after its ack
   * - any
     - ``pstrb`` not 4'b1111

Reads are never refused. A legal access registers ``ctl_tbl_req`` and the one
``ctl_X_tbl_valid``, and holds both until the unit's ack.

A ``teq`` write to a line whose ENABLE is clear waits in a hold state while
``teq_ctl_line_busy`` of that line is set, and is sent once it clears. The
TEQ raises that flag for its pipeline latency (18 cycles in the CPE, 13 in the
line card) after each beat of the line, so the wait ends at most one latency
after the line's last beat. Without the hold, a write right after a disable
could change a tap while the line's last samples still read the bank, and
those samples would leave filtered by half of each bank. Reads and refused
writes never wait. The read data is
formatted into the APB word in the ack cycle: 18-bit values (TEQ taps, FEQ
gains, FEQ real mantissa) are sign-extended, and the reference, loading,
accumulator and correlation low words are passed as they are.

Two-word entries
~~~~~~~~~~~~~~~~

FEQ coefficients, FEQ accumulator pairs and correlations are two-word entries.
An entry travels to and from its unit as one 64-bit word, word 1 in [63:32]
and word 0 in [31:0]. Reading word 0 reads the entry and keeps word 1 in the
snapshot register, already formatted. Reading word 1 returns the snapshot at
once, without a table access. Writing word 0 only loads the staging register.
Writing word 1 sends ``{word 1, staging}`` to the unit in one table write.
Both registers are shared by all lines and all three tables and are reset to
zero.

.. list-table:: Word 1 as kept in the snapshot
   :header-rows: 1

   * - Table
     - Word 1
   * - ``fcoef``
     - imaginary mantissa sign-extended to bit 23, shift in [29:24]
   * - ``facc``
     - bits [63:32] of the pair as the FEQ returns them
   * - ``cor``
     - bits [47:32] of the correlation, sign-extended to 32 bits

A correlation write sends the whole word 1, and the correlator keeps bits
[47:0]. Every accumulator write is refused, so its staging path is never
used.

For example, to set tone 100 of line 2 firmware writes word 0, then word 1.
The first write completes at once, the second waits for the FEQ. If ADAPT is
set, both writes are refused and the staging register keeps its old value.

Interrupts and counters
-----------------------

Each line and the global block have a W1C status register and an enable
register. A status bit is set by its event and cleared by a write with a one
in that bit and its byte strobe set. The set wins when an event meets the
clearing write in one cycle. ``IRQ_LINES`` shows, per line, whether any
enabled status bit is set, and ``irq`` is a flop holding the OR of all
enabled status bits, line and global. An event is therefore seen on ``irq``
two cycles after its pulse.

.. list-table:: Event sources
   :header-rows: 1

   * - Bit or counter
     - Source
   * - SYM_DROP, DROP_COUNT
     - ``buf_ctl_event.sym_drop``
   * - SENT_COUNT
     - ``buf_ctl_event.sym_sent``
   * - STUFF_REFUSED, STUFF_REFUSED_COUNT
     - ``tim_ctl_event.stuff_refused``
   * - BANK_SWITCHED, FRAME_APPLIED, OFFSET_APPLIED
     - ``tim_ctl_event``
   * - REF_SENT
     - ``buf_ctl_event.ref_sent``
   * - LOAD_SWAPPED
     - ``feq_ctl_load_swapped``
   * - TRAIN_DONE, EPOWER_DONE
     - ``feq_ctl_line_event``
   * - COR_DONE
     - ``cor_ctl_done``
   * - LOCK, LOCK_LOST
     - ``trk_ctl_lock``, ``trk_ctl_lock_lost``
   * - SLV_DONE, SLV_FAILED
     - ``slv_ctl_done`` for the line, or a refused offer (FAILED)
   * - TSEQ_DONE, TSEQ_FAILED
     - the line's training sequencer
   * - global framing bits and counters
     - ``feq_ctl_event``
   * - AFE_OVERRUN, AFE_OVERRUN_COUNT
     - ``afe_ctl_overrun``, counted per cycle

The two framer event vectors of a line are ORed, because each unit drives
only its own fields. Counters are 32 bits, stop at all ones, and are cleared
only by global reset.

Solver jobs
-----------

Each line keeps its job registers in ``gmb_ctl_slv``. A start, from
``SLV_CMD`` or from the line's sequencer, sets the line's offer flag, and the
job leaves on ``ctl_slv_job`` with the register values and the line's
generation as ``tim_ctl_status`` shows it. ``gmb_ctl_slv_port`` passes the
lowest offering line to the solver, holds the others, and sends each done
pulse back to the line named in the result. A line has one job at most and the
queue has four entries, so ``slv_ctl_job_ready`` is always high for an offer
in practice, and a sequencer that starts a job in the same cycle as another
line's waits a cycle or two.

The line's busy flag runs from the accepted start to the done pulse. A soft
reset in that time marks the job as aborted. The solver gets the soft reset
pulse on ``ctl_slv_abort`` one cycle after the accepted write and ends the job
with ``SLV_ABORTED``, and we store ABORTED with zero results and raise no
interrupt, whatever the solver reports. This also covers a job whose done
pulse and commit fall in the cycle of the soft reset pulse. The TEQ refuses
that commit because the pulse is in the same cycle, so both sides agree that
the taps did not arrive. A job that ends in the cycle of the accepted write
itself commits and is reported as usual, because its soft reset comes later.

An offer that the solver has not taken when a soft reset is accepted is
withdrawn, and the flag clears without a done. A refused offer clears the flag
at once and sets ``SLV_STATUS.REFUSED``. The registers never hold an
out-of-range field and the port lets one job per line through, so the checker
treats a refusal as an error.

The TEQ keeps one staging copy of 32 taps for all lines. The solver writes the
taps of one job and commits them before the next job can write any, so a
second copy per line would never be used.

Training sequencer
------------------

``gmb_ctl_tseq`` runs one line's sequence as a small state machine, and
``gmb_ctl_seq`` around it holds ``TSEQ_CFG``, ``TSEQ_DATA`` and the per-step
status and enable registers and decides whether a start is taken. The start
write carries FIRST and LAST, which we store with the start. Each step then
goes through the same two states:

.. list-table::
   :header-rows: 1

   * - State
     - What happens
   * - issue
     - one cycle, in which the step's command is driven combinationally into
       the line block, exactly where an accepted firmware write of that cycle
       would go
   * - wait
     - the step waits for its outcome (lock, ``cor_ctl_done``, the job's end,
       BANK_PENDING and OFFSET_PENDING clear, TRAIN_AVERAGED,
       ``train_done``, ``frame_applied``)
   * - check
     - one cycle after ``cor_ctl_done``, to fail if ``cor_ctl_saturated`` is
       set
   * - swap wait
     - DATA with SWAP only, until ``feq_ctl_load_swapped``

When a step ends we either finish (the step was LAST) or go to the issue state
of the next one, so every command leaves one cycle after the step before it
ended. Driving the commands from the issue state rather than from a flop means
that our own pending flags are already up in the first wait cycle, and the
wait for BANK_PENDING and OFFSET_PENDING to clear cannot end early. SWITCH
reads ``SLV_DELAY`` from the result register, which the job's end has loaded
by then, so a SWITCH run alone uses the last job's delay with no extra path.

The commands reach the rest of control as follows:

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Taken by
   * - CORRELATE
     - ``cor_start``
     - ``gmb_ctl_train``, like ``COR_CMD.START``
   * - SOLVE
     - ``job_start``
     - ``gmb_ctl_slv``, like ``SLV_CMD.START``
   * - SWITCH
     - ``bank_switch`` with ``offset``
     - the line, as ``bank_switch`` and ``offset_load`` in one
       ``ctl_line_cmd``
   * - AVERAGE
     - ``train_start`` with ``train_epoch``
     - ``gmb_ctl_train``, which loads ``FEQ_TRAIN.EPOCH`` and sends
       ``ctl_feq_cmd.train_start``
   * - REFERENCE
     - ``ref_send``
     - the line, like ``CMD.REF_SEND``
   * - DATA
     - ``frame_load``, then ``load_arm`` and ``adapt_set``
     - the line's ``FRAME`` register, the ``LOAD_SWAP`` register and pulse,
       and ``CTRL.ADAPT``

``load_arm`` and ``adapt_set`` are not issue-state commands. They are driven
in the cycle of the event they answer (``frame_applied`` or
``feq_ctl_load_swapped``), so the registers change on the same edge as the
interrupt status bit of that event. The loading swap target is the line's
``tim_ctl_status.seq`` in the ``frame_applied`` cycle, which the timing stage
has already moved to the new period.

A correlator done pulse within four cycles of a correlation start is ignored,
because it can only belong to the job that the start replaced. A soft reset
(``cancel``) or an accepted ``CTRL`` write that clears ENABLE (``disable``)
stops the machine in the same cycle and suppresses every command of that
cycle. The disable also raises TSEQ_FAILED and the STEP_FAILED bit of the
current step. Both win over a step that would end in that cycle.

``tseq_late`` is set while the sequence runs with LAST at AVERAGE or later.
The line, ``gmb_ctl_train`` and ``gmb_ctl_seq`` use it for the extra refusals
of FRAME, LOAD_SWAP, FEQ_TRAIN and the FEQ and reference commands, so nothing
else can change the frame, the loading or the FEQ's training while the
sequence still has to do it.

Pilot lock
~~~~~~~~~~

The tracker tells us about lock only through its ``trk_ctl_lock`` and
``trk_ctl_lock_lost`` pulses, so ``gmb_ctl`` keeps a lock flag per line for the
sequencer. The flag is set by ``trk_ctl_lock`` and cleared by
``trk_ctl_lock_lost``. It is also cleared by everything that restarts the
tracker's loop without a pulse:

* an accepted write to ``PILOT0`` or ``PILOT1`` of the line, seen as a
  ``trk_ctl_tbl_ack`` without ``err`` for a write to entry 0 or 1 of the
  line's ``trk`` window,
* the line's ``soft_reset`` pulse,
* ``tim_ctl_event.frame_applied``,
* any change of ENABLE and TRACK both set, compared with the cycle before.

A clear wins over a set in the same cycle. The sequencer's lock input is
``!CTRL.TRACK || flag``, so with TRACK clear the lock step ends in its first
wait cycle, and with TRACK set it waits for the tracker. The sequencer
registers its lock input, and a cycle in which the input falls while it
correlates sends a new correlation start at once and adds one to RESTARTS.
Setting TRACK during a correlation therefore restarts it, because the flag is
still clear.

The tracker sees a soft reset or a frame change only when the tags of the new
period arrive, so it can still finish a symbol of the old loop after our clear
and declare lock with it. We drop such a lock at the source of the confusion.
The tracker sends the sequence number of the declaring symbol on
``trk_ctl_lock_seq`` with every lock pulse. On a ``soft_reset`` pulse we set a
floor to the line's current sequence number plus one, on ``frame_applied`` to
the sequence number of the new period, and in both cases we raise a guard. A
lock pulse is taken while the guard is up only if its sequence number is at or
after the floor in modulo 2^16 order. The guard comes down once the line's
sequence number is 16 periods past the floor, long after the last symbol of
the old loop has left the tracker, so a loop that locks much later is never
mistaken for an old one. Pilot writes and ENABLE or TRACK changes need no
floor, because the tracker drops the loop's work in progress in the same
cycle.

Timing records and VCXO words
-----------------------------

For every ``buf_ctl_commit_valid`` of a data symbol we write one record on
``rec_feq_valid`` in the next cycle, holding the line, the tag's generation
and sequence number and the line's slope as it was in the commit cycle.
Reference symbols get no record. The slope of a line is its ``SLOPE``
register while TRACK is clear and ``trk_ctl_slope`` while TRACK is set. The
choice is made per line in front of ``gmb_ctl_rec``, which only ever sees one
slope vector.

Each line's ``vcxo_word`` is a flop that follows the ``VCXO`` register while
``CTRL.TRACK`` is clear. While TRACK is set it loads ``trk_ctl_vcxo_word`` on
every ``trk_ctl_vcxo_update`` and holds it in between, so it keeps its old
value until the tracker's first word. ``vcxo_update`` is high for one cycle
whenever the flop changes, whichever the source. The tracker strobes once per
measured symbol even when its word stays the same, and such a strobe does not
reach the port. When TRACK is cleared the flop takes the register value
again, with a strobe if the value differs. Writes to ``VCXO`` are refused
while TRACK is set, so the register still holds the word from before
tracking.

Checker
-------

``gmb_ctl_chk`` is bound to every instance of ``gmb_ctl``. It checks the APB
rules (``pready`` and ``pslverr`` only in the access phase, stable signals
while waiting, register accesses in the first access cycle, every access done
within 20 cycles of its setup phase and a TEQ bank write within 40), the table handshakes (one valid at a
time, held with a stable request until the ack, one ack per request, within
16 cycles), that a refused transfer raises no table valid and no command
pulse, that every forwarded table write is legal against the state of its
line, and that every command pulse is legal when it leaves. The tracker's
window is checked for its handshake only, because the tracker refuses an
access after it has been forwarded. A slip or stuff pulse must follow an
accepted APB write or a tracker request of the same kind in the cycle before,
and while TRACK is set only the tracker request will do. A pulse with both
``bank_switch`` and ``offset_load`` is the training sequencer's, because no
single write can give both. The other command bits always need an accepted
write or the sequencer's command of the cycle before, and a refused write may
share its cycle with a tracker request or a sequencer command, which then
leaves alone.

The checker also carries the simulation twins of the control proof (see the
formal document, section "Control unit"). For every line it checks that a
``SLV_CMD`` or ``TSEQ_CMD`` start is refused in every state that the interface
specification lists, that an unblocked sequencer start is taken and runs, that
the writes a running sequence owns are refused, and that a TEQ bank write of a
disabled line reaches the TEQ only once the line's samples have left it. It
also checks the sequencer's own commands: one at a time, only while it runs,
each legal against the line's state, and no sequence left running once ENABLE
falls. It reads the line state through ``line_view``, an array of
``gmb_ctl`` that only the checker uses.

``gmb_ctl_slv_chk``, also bound to ``gmb_ctl``, checks the solver job port:
no offer is refused, a line never has two jobs in the solver, an offer
carries the line's current generation and never meets a pending bank switch,
every done pulse belongs to a job in flight, and no bank switch of a line
leaves, and its active bank does not change, while its job is in flight.
