Vectoring matrix
================

The matrix (``gmb_vec_matrix``) sends every symbol of its direction's buffer
out, one tone every two cycles. It takes the head symbol from the buffer,
issues one buffer read per tone and, for tones of set members in the band, the
coefficient row of the tone. The results run through a fixed pipeline into an
output FIFO. Complete upstream sync sets that are not skipped also read the
direct-path estimate and the pattern byte of each member tone and leave the
error ``e_i`` for the update unit. There is one matrix per direction: upstream with 32-bit parts and the
21-bit tag, downstream with 16-bit parts and the 16-bit tag. Everything that
only the upstream direction needs is generated only there.

The matrix also holds the direction's sync tracker (``gmb_vec_sync``). The
tracker keeps the sync reference, works out each set's phase and sync count,
owns the sync pattern RAM and, downstream, the table of recent sync sets that
the update unit reads for the CPE reports.

Files: ``gmb_vec_matrix.sv`` (head, issue, credits),
``gmb_vec_matrix_path.sv`` (datapath), ``gmb_vec_matrix_cmul.sv`` (complex
multiply lane), ``gmb_vec_matrix_out.sv`` (output FIFO, flush bookkeeping,
SAT pulses), ``gmb_vec_matrix_sets.sv`` (upstream set slots, held sync set,
closing dones), ``gmb_vec_sync.sv`` (tracker, pattern RAM, sync table). The
checker is ``dv/chk/gmb_vec_matrix_chk.sv``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Use
   * - head symbol
     - ``buf_mat_sym_valid``, ``mat_buf_sym_ready``, ``buf_mat_sym``
     - valid/ready, one descriptor per symbol
   * - buffer reads
     - ``mat_buf_rd_valid``, ``mat_buf_rd_tone``, ``mat_buf_rd_last``, ``buf_mat_rd_data``
     - tone k of every line, data two cycles later
   * - flush
     - ``ctl_mat_flush``, ``mat_buf_flush_drop``, ``mat_buf_out_idle``
     - the control unit's flush pulse (the buffer gets the same one), the
       number of taken symbols the matrix dropped, one cycle later, and an
       empty matrix
   * - output
     - ``m_tvalid`` ... ``m_tlast``
     - AXI4-Stream, TID the line, TUSER the tag
   * - coefficient rows
     - ``mat_coef_rd_valid``, ``mat_coef_rd_row``, ``coef_mat_rd_data``
     - row ``{k, i}``, data two cycles later
   * - direct-path rows (US)
     - ``mat_diag_rd_valid``, ``mat_diag_rd_row``, ``diag_mat_rd_data``
     - row ``{k, i}``, data two cycles later
   * - sync errors (US)
     - ``mat_upd_err_*``, ``mat_upd_done_valid``, ``mat_upd_done``, ``upd_mat_busy``
     - error writes, end of a sync set, update running
   * - sync table (DS)
     - ``upd_sync_rd_count``, ``sync_upd_entry``
     - entry of a sync count, one cycle later
   * - pattern
     - ``upd_pat_rd_*``, ``pat_upd_rsp_*``, ``ctl_pat_req_*``, ``pat_ctl_rsp_*``
     - update reads and the APB window
   * - registers
     - ``ctl_mat_live``, ``ctl_mat_pilot``, ``ctl_mat_sync_*``, ``mat_ctl_sync_ref``, ``mat_ctl_sat``
     - period, pilots, reference commit and value, SAT pulses of sent tones

Operation
---------

A symbol is taken from the buffer (``buf_mat_sym_valid`` and
``mat_buf_sym_ready``) when the previous one has issued its last read, which
can be the same cycle as that read. Its tones are then read in order, tone 0
first, one read every two cycles, with ``mat_buf_rd_last`` on the last. The
first read comes two cycles after the take. A read is issued only when the
output FIFO has room for that tone and every tone still in flight, so
backpressure on ``m_tready`` stops the reads and never the pipeline.

For a tone k of a member of line i, we read the coefficient row ``{k, i}`` in
the cycle of the buffer read when ``BAND_LO <= k <= BAND_HI``. Coefficients of
terms whose line is outside the set's vectored mask are zeroed when the row
comes back. Non-members, tones outside the band and members of a line outside
the vectored mask get all three terms zeroed and go through the same sums, so
they leave unchanged. Nothing in the pipeline depends on whether a tone is
computed, so every tone takes the same 11 cycles from its read to the FIFO.

A tone that clamps carries a SAT flag into the output FIFO, and
``mat_ctl_sat`` pulses the line's bit in the cycle after the tone is taken on
the output. A tone that a flush discards is never counted.

Flush
~~~~~

A flush drops every symbol that the matrix has taken but not yet shown. A
symbol is shown when its first tone is at the FIFO head with ``m_tvalid``
high, and from then on it is sent whole. The output stage keeps three pieces
of state:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Changes
   * - ``pending_q``
     - symbols taken and not yet shown
     - +1 at a take, -1 when a first tone is shown for the first time, 0 at a
       command
   * - ``killed_q``
     - symbols dropped by a command whose tones have not all left the FIFO
     - + ``pending_q`` at a command, -1 when a discarded tone carries TLAST
   * - ``open_q``
     - a shown symbol whose last tone has not been taken
     - set when a first tone is shown, cleared when the TLAST tone is taken

Because the pipeline keeps the stream in order, the FIFO head always holds the
rest of the open symbol first, then the tones of killed symbols, then those of
pending ones. So when nothing is open and ``killed_q`` is not zero, we pop the
head with ``m_tvalid`` low. In the command cycle itself the symbols pending
then count as killed, so a first tone that would have been shown in that
cycle is hidden too. The head of an open symbol is never hidden, so
``m_tvalid`` never falls before its tone is taken. In the cycle after the
command ``mat_buf_flush_drop`` carries the number of symbols killed, and the
buffer adds it to its own drop count. The buffer withdraws its offer in the
command cycle, so no take meets a command.

For example, with the output ready, symbol A's last tones leaving and two
one-tone symbols B and C taken behind it, a command kills B and C. A finishes,
``mat_buf_flush_drop`` is 2 in the next cycle, and the tones of B and C are
popped unseen when they reach the head.

When the command finds pending symbols while a symbol is still being read,
that symbol is the newest taken, so it was never shown. Its first read after
the command cycle is its last, with ``mat_buf_rd_last`` high and no
coefficient read, error write or done. This ends the buffer's read
context at once, so its drop does not wait for the rest of a long member. The
read follows the usual spacing and credit rule, and its tone goes through the
pipeline and is discarded with the rest of the symbol. A read that leaves in
the command cycle itself goes out as usual.

``mat_buf_out_idle`` is high while no symbol is being read, no tone is in
flight or in the output FIFO, and no closing done is due. It comes straight
from flops. The buffer must not drop before it is high, so that the symbol
being sent at a flush has left the output before ``FLUSH_BUSY`` clears and the
input takes a new symbol.

Upstream the command also ends the sets that can get no further member,
because the buffer drops every stored symbol. These are every set with a live
slot, and the set of a killed last member. A held set lives on only if its
last member was taken and not killed, and then its own done lets it go.
Otherwise the hold ends at the command. Every slot is freed. See
`Finished upstream sync sets`_ for the closing dones these sets send.

Datapath
--------

All reads return two cycles after the request and are held for the tone's two
cycles. Two complex multiply lanes share the work. In the first cycle of a
tone lane 0 takes term 0 and lane 1 takes term 1. In the second cycle lane 0
takes term 2 and lane 1 multiplies the tone's own value ``y_i`` by one
(0x4000 in Q2.14). The sum of all lane products is then ``acc + y_i 2^14``.
We add the rounding half (``2^13``) to it, so one arithmetic shift by 14
gives ``y_i + ((acc + 2^13) >>> 14)`` exactly, and the result is saturated to
the part width.

Each lane splits a 32-bit tone part into a signed upper half and an unsigned
lower half (17 bits with a zero sign bit), so every multiply is 16x16 (17x16
for the lower half) in a stage of its own. The next stage joins the halves,
and the lane hands its four real products to the sums. Downstream the parts
are 16 bits wide, the multiply is whole, and the join stage is kept as a
plain register so both directions have one latency.

The sums never propagate a carry across the whole word until the end. Each
part of a tone is the sum of eight lane products, four from each cycle, and
the real part subtracts half of them. A subtracted product enters inverted,
and the four ones that the inversions leave out are added back together with
the rounding half as one constant (``2^13 + 4`` for the real part, ``2^13``
for the imaginary part). Rows of full adders reduce the first cycle's four
products and the constant to a sum and a carry word, and the second cycle's
four products join those two words in the next stage. The one carry-propagate
add is then split over two stages: the low half (25 bits upstream, 17
downstream) first, its carry registered, and the high half next. Every word
is 51 bits upstream and 35 downstream, which holds the whole sum, so the
wrap of the inverted products cancels and the result is exact.

For example, with a real part of ``P0 - P1`` on each lane in each cycle, the
real sum is ``P0 + ~P1 + P0' + ~P1' + ... + (2^13 + 4)``, because ``~P``
equals ``-P - 1`` in two's complement.

.. list-table:: Pipeline, in cycles after the buffer read (c0)
   :header-rows: 1

   * - Cycle
     - Step
   * - c0
     - buffer read, coefficient read
   * - c2
     - read data arrives and is held
   * - c3, c4
     - lane operands for the first and the second half
   * - c4, c5
     - partial products, joined products (lane 0 and 1, first half)
   * - c6
     - products of terms 0 and 1 and the constant reduced to a sum and a carry word
   * - c7
     - products of term 2 and the own term added to both words
   * - c8
     - low half of the carry-propagate add
   * - c9
     - high half (the whole sum, up to PART_WIDTH + 19 bits)
   * - c10
     - shift by 14, saturate, clamp flag
   * - c11
     - tone and its SAT flag pushed into the output FIFO
   * - c6
     - direct-path and pattern reads of a tone that forms a sync error
   * - c8 to c10
     - D and signs captured, terms of ``-D x`` negated, added
   * - c11, c12
     - ``z - D x`` and its 32-bit saturation
   * - c13
     - error write to the update unit
   * - c14
     - done pulse after the last tone of a finished upstream sync set

For the 2,573 ps clock a multiply stage holds one 17x16 multiply, the join
stage one add of 32 bits, the carry-save stages three rows of full adders, and
the last two stages of the sum one add of 26 bits at most.

Upstream sync errors
~~~~~~~~~~~~~~~~~~~~

The direct-path and pattern reads of a tone that forms a sync error are issued six cycles after
its buffer read, so their data lands when the output tone is two stages from
ready and nothing has to wait for it. The signs of ``x_i = p_i v_i`` come from
the line's pilot bit, which we pick once per symbol from ``ctl_mat_pilot`` at
entry ``count mod 2^PILOT_LOG2``, and from bits 2i and 2i+1 of the pattern
byte. ``D x`` needs no multiplier, because each of its parts is a sum of
``+-D_re`` and ``+-D_im``. For example, with ``x = 1 - j`` we get
``dx_re = D_re + D_im`` and ``dx_im = D_im - D_re``. The error
``sat32(z - D x)`` goes out on ``mat_upd_err_valid`` with the row ``{k, i}``
and the data ``{im, re}``, at most once every two cycles.

Sync tracker
------------

The reference ``{index, phase, count}`` resets to zero. A commit from the
registers (``ctl_mat_sync_commit``) loads it, and it is always visible on
``mat_ctl_sync_ref``.

When the head symbol is the first member of a set (``in_set`` and
``set_first``), the tracker starts at once, usually while the previous symbol
is still being issued. It forms the step ``d = set_index - ref.index`` in 16
bits, so the wrap of the set index is taken care of, and divides
``ref.phase + d`` (17 bits) by ``SYNC_PERIOD`` with a restoring division. Each
cycle runs three restoring steps in a row (three compare-and-subtract stages
of 10 bits), so six rounds give the quotient and the remainder, and the result
is ready 7 cycles after the head showed.
Taking the head then moves the reference to ``{set_index, remainder,
ref.count + quotient}``. The set is a sync set when the remainder is zero. With
a period of 0 the result is ready at once, no set is a sync set and only the
index moves.

A commit, a change of the period or a change of the head restarts the
division, and the head is not taken in a cycle with a commit. A commit that
meets a set leaving therefore wins, and the set is judged against the
committed reference. For example, with the reference ``{0xFFFE, 250, 7}``, a
period of 257 and a set index of 0x0005, the step is 7, the dividend 257, and
the set is a sync set with count 8 and phase 0.

The first member stores its set's sync state (is_sync, count, skipped) in one
of eight slots, keyed by the set index, and the later members of the set find
it there. The last member frees the slot, and a flush frees them all. The
slots are taken in turn and the buffer never holds more than four sets, so a
live slot is never reused.

Pattern RAM
~~~~~~~~~~~

The pattern (4,096 bytes, one ``gmb_ram_sp``) has three users. The matrix
reads of upstream sync tones have a fixed latency, so they always take the RAM
and their data is registered for one more cycle. The APB window
(``ctl_pat_req_*``) goes next, and the update unit's reads
(``upd_pat_rd_*``) take the cycles that are left. Both are answered by a pulse
in the cycle after they were taken, a window write included. The matrix reads
at most every other cycle, so a window request waits at most one cycle. The
window must go before the update unit because its access has a bound.

Downstream sync table
~~~~~~~~~~~~~~~~~~~~~

Downstream, the first member of every sync set writes the entry
``count[3:0]`` of a 16-entry table with its count, completeness and captured
configuration. ``sync_upd_entry`` gives the entry of ``upd_sync_rd_count`` one
cycle after the count is presented. We set its valid bit only when the stored
count equals the requested one, so an entry that a newer sync set overwrote
reads as absent. A write in the cycle of the read is seen by the read. Reset
clears the valid bits.

Finished upstream sync sets
---------------------------

Upstream, the last member (``set_last``) of a complete or a skipped sync set
pulses ``mat_upd_done_valid`` 14 cycles after its last buffer read, one cycle
after its last error write.
The payload is ``{skipped, complete, count, cfg}``. A set is skipped when its
first member is taken while any of these hold:

* ``upd_mat_busy`` is high;
* an earlier complete sync set that forms errors has not yet sent its done
  pulse;
* that pulse was sent less than four cycles ago, to cover the cycle the
  update unit takes to raise its busy flag.

An incomplete sync set makes no update, so its members form no errors and
read no direct-path estimates, and it holds nothing back. Unless it was
skipped it sends no done either. Its members can leave interleaved with those
of a complete set behind it, and its done would then end the update unit's
error window while the complete set is still writing errors.

A skipped set forms no errors and reads no direct-path estimates, but it still
sends its done pulse, so the update unit can count it.

A complete sync set that a flush ends before its last member is sent would
never send its done, and the update unit would keep its error window open, so
every later sync set would be skipped. Every sync set that still has members
to come when the flush finds it therefore sends a closing done, complete or
not, and so does a complete or skipped set whose last member was killed. The
closing done has ``complete`` clear, the set's own ``skipped`` flag and count,
and a zero configuration. An incomplete done ends the window without an
update, and a skipped one is counted in ``US_SYNC_SKIP``. The exception is a
skipped set whose first member was killed, which sends nothing, because it
counts in neither counter. The closing dones wait until the last read of the
symbol being read at the command has sent its error writes and any done of
its own. They then go out one per cycle, the skipped ones first, because a
skipped set's done inside the error window leaves the window open.

Hazards
-------

* A symbol is taken only after the previous one has issued its last read, so
  the read stream of one symbol is never interleaved with another.
* The output FIFO (12 entries) is never offered a tone it cannot take, because
  a credit is spent when the read is issued and comes back when the tone
  leaves.
* The done payload is loaded at the last read of a set's last member and used
  14 cycles later. Members carry at least 256 tones (N/2 at N = 512), so no
  second payload can arrive in between. The checker asserts it.
* A member that was never shown has at most 12 tones in flight, so a killed
  member is always still being read and ends at its abort read. No done of a
  killed member is ever in the pipeline.
* Closing dones go out within about 25 cycles of the last read of the symbol
  being read at the command. A new set's first member needs its 256 or more
  tones to arrive after the buffer's drop before it can be taken, so no new
  set starts, and no set's own done comes, while closing dones are due. The
  checker asserts both.
* Errors written for a killed member's tones, before or after the command, are
  harmless. The set's own done never comes, its closing done ends the window
  without an update, and the next set that forms errors rewrites them.
* Sync sets that overlap in the order, which only happens with a period below
  about four sets and lines out of step, are handled by the skip rule above,
  so no set's errors overwrite those of a complete set the update unit has
  not read.
* ``pending_q`` plus ``killed_q`` never passes 13, because every such symbol
  but the one being read has a tone among the 12 in flight. Four bits suffice for both
  and for ``mat_buf_flush_drop``. The checker asserts the bound.

Ports and timing
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - output rate
     - one tone every 2 cycles while ``m_tready`` is high, across symbols and on sync sets
   * - take to first buffer read
     - 2 cycles
   * - buffer read to output FIFO push
     - 11 cycles (``m_tvalid`` one cycle later)
   * - take to first output tone
     - 14 cycles
   * - first member of a set at an idle matrix, head valid to take
     - 7 cycles (0 when it showed 7 cycles before the previous symbol's last read)
   * - tone taken on the output to SAT pulse
     - 1 cycle
   * - flush command to ``mat_buf_flush_drop``
     - 1 cycle
   * - flush command to the abort read (output ready)
     - 1 to 2 cycles
   * - last read of the symbol being read at a flush to the first closing done
     - 16 cycles (17 from the command when no symbol is being read)
   * - buffer read to direct-path and pattern read
     - 6 cycles
   * - buffer read to error write
     - 13 cycles
   * - last buffer read to done pulse
     - 14 cycles
   * - sync table read
     - 1 cycle
   * - pattern window and update reads, take to response
     - 1 cycle (window waits at most 1 cycle)
   * - output FIFO depth
     - 12 tones

The whole-block synthesis at the slow corner (``make synth-vec``) gives these
figures for the two instances, with the flush handling in. Neither instance
holds the worst path of the block's estimate. The latest paths inside the
upstream matrix are now its 17x16 partial products, and the carry-save sums
are not among them. The layouts of the current netlist (``make pnr``) meet the 2,573 ps clock
with 436 ps (upstream) and 598 ps (downstream) of setup slack at the slow
corner.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
   * - upstream (32-bit parts)
     - 23,379
     - 4,847
   * - downstream (16-bit parts)
     - 16,646
     - 3,922

Downstream keeps no set state, because only the first member of a sync set
needs its sync state there, for the table entry.

What the matrix adds to the specification
-----------------------------------------

The interface specification leaves these points open, and we decided them as
follows.

* The head can be taken in the cycle of the previous symbol's last read.
* The sync reference moves when a set's first member is taken by the matrix,
  14 cycles before its first tone is shown while the output is ready.
* A sync set is skipped under the three conditions above, not only while the
  update unit is busy.
* Done pulses are sent for every complete or skipped upstream sync set, and
  members of an incomplete sync set form no errors.
* A window write to the pattern answers with a pulse whose data is not
  defined.
* The sync table entry reads as valid only for the count that was asked for.
* A symbol killed by a flush while it is being read ends at its first read
  after the command cycle, with ``mat_buf_rd_last`` before its tone count.
* ``mat_buf_flush_drop`` comes in the cycle after the command, and a SAT pulse
  in the cycle after its tone is taken.
* A sync set cut short by a flush sends a closing done, as described above.

Verification
------------

The unit testbench (``dv/unit/vec_matrix``) runs both directions against
models of the buffer, the coefficient and direct-path stores, the update unit
and the register side, with expected values from a reference of the Matrix,
Sync symbols and Upstream sync errors sections written in the testbench.
Read data is random junk in every cycle it is not due. The phases cover
random coefficients and tones with heavy saturation, members in random order
with non-members between them, missing members, the last member of a set held
behind the first member of the next, random backpressure, commits during
traffic, periods of 0, 1, 2, 3, 257 and small random values, the wrap of the
set index and of the sync count, skipped sync sets, a reset in mid-traffic and
a rate phase in which every output tone must follow the previous one by
exactly two cycles. A further phase stores a complete sync set right behind
an incomplete one, on its own, behind the update of a complete set and after a
flush, and checks that the complete set is not skipped and forms all its
errors, and that the incomplete set sends a done only when it was skipped. Six
flush phases model the buffer's side of a flush and place commands in the cycle a first tone is due, while a shown symbol's last
tones leave with short symbols taken behind it, on a member being read (a
first member that started a hold, the last member of a held set, or any),
at a full FIFO with the output stalled, with nothing pending, during a
flush and at random. Their members carry 32 to 48 tones. The testbench also
models the update unit's error window, so a sync set cut short without a
closing done would leave every later sync set skipped. It checks every tone
while it is shown, every SAT pulse, read (tone and last flag), row, error,
done pulse and its cycle, the drop count in every cycle, the closing dones
and their order, that ``mat_buf_out_idle`` is never high while a tone taken
before is still to leave, the reference after every cycle, the sync table and the
pattern ports. ``make unit-vec_matrix`` runs it in the simulator and in
Verilator.

The bound checker runs in this testbench and in every top-level test of the
block. Besides the read order, flush and credit rules, it follows each set's
part in an update. It keeps its own sync state for every set in flight, from
the reference that it checks, and takes only the skip of a first member from
the design, because the skip depends on the update unit's timing. A buffer
read is tagged when it is not an abort read and its tone lies in the band of
a vectored member of a complete sync set that was not skipped. The tag is
delayed by the pipeline's latencies, and the checker asserts these rules:

* A direct-path read comes only 6 cycles after a tagged read
  (``a_diag_from_complete_set``).
* An error write comes only 13 cycles after a tagged read
  (``a_error_from_complete_set``).
* Every tagged read gives its error write 13 cycles later
  (``a_complete_set_errors``).
* ``upd_mat_busy`` rises only in the cycle after a tagged error write or the
  done of a complete sync set that was not skipped, so an incomplete sync set
  never makes the update busy (``a_busy_for_complete_set``).
