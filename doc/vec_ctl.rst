Vectoring control unit
======================

The control unit (``gmb_vec_ctl``) is the vectoring block's APB4 slave. It
holds the registers of both directions and the global ones, turns ``CTRL``
writes into flush and clear commands, stages the sync reference, counts the
events of the buffers, matrices and update unit, and raises ``irq``. It also
opens windows onto the coefficient stores, the sync pattern RAMs and the
upstream direct-path store. Every refusal of the register map is decided
here, so the other units only ever see commands they must carry out.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``gmb_vec_ctl``
     - wiring, interrupt event vectors
   * - ``gmb_vec_ctl_apb``
     - APB protocol, block decode, response multiplexer
   * - ``gmb_vec_ctl_dir``
     - one direction's register file, commands, staging, line counters
   * - ``gmb_vec_ctl_window``
     - ``COEF_ADDR``, ``COEF_DATA``, ``PATTERN_ADDR``, ``PATTERN_DATA``
   * - ``gmb_vec_ctl_diag``
     - ``DIAG_*`` of the upstream block, with the snapshot
   * - ``gmb_vec_ctl_global``
     - ``ID``, interrupt status and enables, report and sync counters, ``irq``
   * - ``gmb_vec_ctl_counter``
     - 16-bit saturating counter with a clear that wins
   * - ``gmb_vec_ctl_pkg``
     - offsets, access and response records

Decode and wait states
----------------------

The APB module captures the access in its setup phase: the block it falls in
(global, upstream, downstream, the upstream ``DIAG_*`` range or nothing), the
offset inside the block, ``pwrite``, ``pwdata`` and whether ``pstrb`` is
4'b1111. The access phase then works from these flops. Each block answers
with a record of ready, error and read data, and ``pready`` is the selected
block's ready during the access phase. Unaligned addresses and addresses
outside the three blocks complete at once with PSLVERR.

A register answers ready in the first access cycle, and a write takes effect
at the end of that cycle. Its error flag is computed in the same cycle from
the captured data and the live busy inputs. A write that fails changes
nothing. The failures are, in order of the decode: an unmapped offset (which
includes the registers of the other direction only), a write with a partial
strobe, a write to a read-only register, a read of ``CTRL``, a value out of
range and a refused write.

A window access raises its store request in the first access cycle. The
request is made of flops (the captured access and the address registers), so
it holds while the store keeps ready low. Once it is taken, a flag keeps the
valid low until the access ends, so one access makes exactly one request. The
access completes in the cycle of the store's response, and read data comes
straight from the response. Our own share of a window access is therefore
zero cycles beyond the store's. Note that the response then drives ``pready``
and ``prdata`` in the same cycle through about 450 ps of read multiplexer, so
the stores must take ``rsp_valid`` and the row from flops. Registering the
response here instead would cut that path for one more cycle per window
access, but the block's tests time the row meetings on completion in the
response cycle.

If a setup phase falls in reset, ``pready`` stays low and the access is
captured in the first cycle out of reset, so it ends one cycle later than
usual.

Register file
-------------

Each direction is one instance of ``gmb_vec_ctl_dir`` with ``UPSTREAM`` set or
clear. The registers are plain flops with an enable per field group, and they
drive the output records directly:

.. list-table::
   :header-rows: 1

   * - Output
     - Registers
   * - ``ctl_*_cfg``
     - ``VEC_MASK``, ``ADAPT_MASK``, ``LOG2N``, ``BAND``, ``STEP[l]`` (STEP
       and DSTEP), ``DECIM``
   * - ``ctl_*_live``
     - ``SET_OFFSET[l]``, ``SET_TIMEOUT``, ``SYNC_PERIOD``, ``PILOT_LOG2``,
       ``SYNC_SCALE``, ``ERR_AGE``
   * - ``ctl_*_pilot``
     - ``PILOT[l][w]``, 4 x 256 flops per direction
   * - ``ctl_*_sync_ref``
     - the staged ``SYNC_INDEX`` and ``SYNC_PHASE`` and the ``SYNC_COUNT``
       value, loaded together
   * - ``ctl_*_flush``, ``ctl_*_clear_valid``, ``ctl_*_clear``,
       ``ctl_*_sync_commit``
     - command pulses

Upstream, ``SYNC_SCALE`` and ``ERR_AGE`` have no flops: the live record
carries 0 and 4. The upstream block has no ``ERR_DROP`` counters, and
``STATUS.UPDATE_BUSY`` is tied low downstream.

A new configuration takes effect at the clock edge that ends the write's
access cycle. A set that opens in that cycle still sees the old value, as the
meeting table of the specification asks.

Commands
~~~~~~~~

``CTRL``, ``SYNC_COUNT`` and the clears leave as one-cycle pulses from flops,
one cycle after the write's access cycle. The buffer and the coefficient store
raise their own busy bits a cycle or two later. To cover that gap we keep a
pending flag per direction for the flush, and a pending line mask for the
clear. Both are set by the write, and they drop when the far side shows busy
in a cycle after the pulse, or done in any cycle after the write. ``STATUS``
shows the OR of the pending flags and the busy inputs, and the clear refusals
use the same OR. A status read right after a command therefore always shows it
busy, and a second clear can never slip in before the store has seen the
first.

The done matters for a flush pulse that reaches the buffer in its drop cycle.
The buffer ignores that pulse and shows no busy for it, so only the done of
the running flush can end the pending flag. For example, with a flush running
and its drop in cycle D, a second ``FLUSH`` write that completes in D - 1
pulses in D. The buffer ignores it, ``flush_done`` pulses in D and
``FLUSH_BUSY`` reads 0 from D + 1. A write that completes in D - 2 pulses
while the buffer is busy and ends the same way. A write that completes in D
itself pulses in D + 1 and starts a new flush. A clear pulse never meets a
done, because the store raises done only in the first cycle after its busy and
a clear write is refused while busy, but the clear mask follows the same rule.
A reset clears the flags and the command pulses together.

A ``CTRL`` write that carries a clear (``CLEAR_ALL`` or any ``CLEAR_LINE``
bit) while any clear busy bit of the direction is set is refused as a whole,
its ``FLUSH`` bit included. A write with ``FLUSH`` alone is always taken, and
a flush over a running one is passed on as another pulse, which the buffer
ignores. With ``CLEAR_ALL`` set the store gets ``all`` and the line bits as
written, and all four lines count as busy.

A ``VEC_MASK`` write is refused when it adds a line (a bit set in the new
value and clear in the old) whose clear busy bit is set. Lines that stay or
leave are never checked. The refusal pulses the direction's ``VEC_REFUSED``
event.

Sync reference
~~~~~~~~~~~~~~

``SYNC_INDEX`` and ``SYNC_PHASE`` writes only load staging flops. A
``SYNC_COUNT`` write loads ``ctl_*_sync_ref`` with the staged index, the staged
phase and the written count, and pulses ``ctl_*_sync_commit`` in the next
cycle. It is refused when the staged phase is not below ``SYNC_PERIOD`` as it
stands at the write. Reads of the three registers return the matrix's live
reference (``*_ctl_sync_ref``), so software sees the reference move as sets
leave. For example, after ``SYNC_INDEX`` = 0x10, ``SYNC_PHASE`` = 3 and
``SYNC_COUNT`` = 7, the matrix gets one commit of {0x10, 3, 7}, and a read of
``SYNC_INDEX`` before the ``SYNC_COUNT`` write still returns the old index.

Windows
-------

``COEF_DATA`` works on the term ``line_term(i, j)`` of row {tone, i}, with
tone, i and j from ``COEF_ADDR``. A read sends READ (``term_en`` one-hot on the
term, data zero) and returns bits [32t+31:32t] of the row. A write sends WRITE
with ``term_en`` one-hot and the term's delta holding the two 16-bit halves of
the written word, sign-extended to 18 bits. With i = j the access never
reaches the store: a read returns 0x00004000 and a write does nothing.

``PATTERN_DATA`` sends a read or a write of the byte at ``PATTERN_ADDR``, and
``PATTERN_ADDR`` steps by one (mod 4,096) when the access completes. A
refused access does not move it.

``DIAG_D_RE`` and ``DIAG_D_IM`` split one row into two accesses. A
``DIAG_D_RE`` read sends READ for the row at ``DIAG_ADDR``, returns the real
part and loads the snapshot with the rest of the row. ``DIAG_D_IM``,
``DIAG_R`` and ``DIAG_R_EXP`` reads return the snapshot and never reach the
store. A ``DIAG_D_RE`` write loads the staged real part. A ``DIAG_D_IM``
write sends WRITE with both parts sign-extended to 34 bits, and completes
when the store answers. The staged part stays, and the snapshot is not
changed by a write.

Counters and interrupts
-----------------------

Every counter is a ``gmb_vec_ctl_counter``: it adds its step, stops at
0xFFFF, and a write to its address clears it. The clear wins over an event
in the same cycle, so the counter reads 0. Per direction there are MISSING,
LATE and SIZE from ``*_ctl_buf_events``, SAT from ``*_ctl_sat`` and
FLUSH_DROP, which counts the cycles in which ``flush_drop`` is high.
Downstream ``ERR_DROP[l]`` counts the cycles in which any ``drop_*`` bit of
line l is set. The global counters add the number of lines that pulse in the
cycle, from 0 to 4, and saturate on the sum.

The status registers take their events every cycle as
``status = (status & ~cleared) | event``, so an event in the cycle of the
W1C write leaves its bit set. The event vectors are built in the top module:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Source
   * - ``IRQ_STATUS``
     - [15:0], [31:16]
     - upstream, downstream ``{sat, size, late, missing}``, 4 bits each
   * - ``IRQ_STATUS2``
     - [3:0]
     - OR of the four ``drop_*`` masks of ``upd_ctl_events``
   * - ``IRQ_STATUS2``
     - [4], [5], [6], [7]
     - ``us_ctl_clear_done``, ``ds_ctl_clear_done``, ``us_ctl_flush_done``,
       ``ds_ctl_flush_done``
   * - ``IRQ_STATUS2``
     - [8], [11]
     - ``sync_skip``, ``sync_done`` of ``upd_ctl_events``
   * - ``IRQ_STATUS2``
     - [9], [10]
     - refused ``VEC_MASK`` writes, upstream and downstream

``irq`` is the OR of the enabled status bits of both registers, taken from
flops through logic, and is low in reset.

Timing
------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - register access
     - complete in the first access cycle, two cycles per transfer
   * - back-to-back transfers
     - a new setup phase can follow every completed access
   * - window access
     - request in the first access cycle, ``pready`` in the cycle of the
       store's response
   * - commands and commit
     - pulse one cycle after the write's access cycle
   * - counters and status bits
     - an event shows in a read that starts in the next cycle
   * - synthesis, slow corner
     - 15,226 cells, 3,590 flops, 2,573 ps met with about 20 ps to spare,
       the longest path from the captured offset to ``prdata``

Decisions beyond the specification
----------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - ``STEP[l]`` downstream
     - DSTEP is kept and read back in both blocks, so both read 0x404 after
       reset. Downstream it reaches ``ctl_ds_cfg.dstep`` and is not used.
   * - ``SYNC_COUNT`` with ``SYNC_PERIOD`` = 0
     - refused, because no phase is below 0
   * - ``CTRL`` write with a refused clear and ``FLUSH``
     - refused as a whole, no flush
   * - ``CTRL`` with no command bit
     - taken, no effect
   * - range checks
     - on the field bits only, since reserved bits are ignored (``LOG2N`` =
       0x1D is taken as 13)
   * - ``STATUS`` busy bits
     - set from the end of the command's write, before the far side shows
       busy
   * - ``FLUSH`` write that completes in the drop cycle of a running flush
     - starts a new flush, because its pulse reaches the buffer after the
       drop
   * - refused ``PATTERN_DATA`` access
     - ``PATTERN_ADDR`` does not move
   * - ``DIAG_D_IM`` write
     - the snapshot is unchanged and the staged real part is kept
   * - ``DIAG_R``, ``DIAG_R_EXP`` writes
     - PSLVERR, as for every read-only register
   * - window write with a partial strobe
     - PSLVERR at once, no store request
   * - ``FLUSH_DROP``
     - one count per cycle of ``flush_drop``

Verification
------------

The checkers ``gmb_vec_ctl_chk`` and ``gmb_vec_ctl_counter_chk`` are bound to
the unit and to every counter. They check that nothing completes and no
command or request leaves in reset, ``pslverr`` only with ``pready``,
``pready`` only in an access phase and within 64 cycles of the setup phase,
window requests held and stable until taken and raised only in an access
phase, at most one store request per access, single-cycle command pulses, no
clear sent over a busy one, and counters that only grow between clears,
stop at 0xFFFF and read 0 after a clear. They also check that the
``STATUS`` flush and clear busy bits are clear in the cycle after a done,
unless the far side is busy or a new command pulse is out.

The unit testbench (``dv/unit/vec_ctl``, ``make unit-vec_ctl``) models the
stores, clears, flushes and sync trackers. Store responses come after random
delays of up to 40 cycles, and the models flag a second request in one access.
It runs in the simulator and in Verilator, about 12,500 checks each, and
covers:

* The C header against the testbench's own map. The header is also built as
  strict ISO C (``-std=c99 -pedantic -Werror``) before the testbench links it.
* The reset value and access type of every register in the map, and the
  configuration outputs after each write.
* PSLVERR on every unmapped word of the three blocks, on addresses past
  them, on unaligned addresses and on partial strobes.
* Every range check, refused clear and refused ``VEC_MASK`` write, with the
  ``VEC_REFUSED``, ``CLEAR_DONE`` and ``FLUSH_DONE`` bits.
* A second ``FLUSH`` whose pulse reaches the buffer one cycle before the
  drop of a running flush, in the drop cycle and one cycle after it, each
  followed by ``STATUS`` reads. The buffer model ignores a command while busy
  or in the drop cycle, as the buffer does.
* Staging and commit of the sync reference, including refused commits.
* Every counter against a count of the driven events, clears that meet an
  event, and saturation of a line counter and of a four-per-cycle total.
* W1C writes that meet events, and ``irq`` against random enables.
* The three windows with random delays, and back-to-back transfers.
* A reset in the middle of a window access, a transfer whose setup phase
  falls in reset, an access in the first cycle after reset, and a reset in
  the cycle of a flush pulse.
