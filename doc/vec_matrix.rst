Vectoring matrix
================

The matrix (``gmb_vec_matrix``) sends every symbol of its direction's buffer
out, one tone every two cycles. It takes the head symbol from the buffer,
issues one buffer read per tone and, for tones of set members in the band, the
coefficient row of the tone. The results run through a fixed pipeline into an
output FIFO. Upstream sync sets also read the direct-path estimate and the
pattern byte of each member tone and leave the error ``e_i`` for the update
unit. There is one matrix per direction: upstream with 32-bit parts and the
21-bit tag, downstream with 16-bit parts and the 16-bit tag. Everything that
only the upstream direction needs is generated only there.

The matrix also holds the direction's sync tracker (``gmb_vec_sync``). The
tracker keeps the sync reference, works out each set's phase and sync count,
owns the sync pattern RAM and, downstream, the table of recent sync sets that
the update unit reads for the CPE reports.

Files: ``gmb_vec_matrix.sv`` (head, issue, set state, credits, output FIFO),
``gmb_vec_matrix_path.sv`` (datapath), ``gmb_vec_matrix_cmul.sv`` (complex
multiply lane), ``gmb_vec_sync.sv`` (tracker, pattern RAM, sync table). The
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
     - period, pilots, reference commit and value, SAT pulses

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

Datapath
--------

All reads return two cycles after the request and are held for the tone's two
cycles. Two complex multiply lanes share the work. In the first cycle of a
tone lane 0 takes term 0 and lane 1 takes term 1. In the second cycle lane 0
takes term 2 and lane 1 multiplies the tone's own value ``y_i`` by one
(0x4000 in Q2.14). The sum of the four lane results is then
``acc + y_i 2^14``, and because the own term has 14 zero bits at the bottom we
place the rounding half (bit 13) there for free. One arithmetic shift by 14
then gives ``y_i + ((acc + 2^13) >>> 14)`` exactly, and the result is
saturated to the part width.

Each lane splits a 32-bit tone part into a signed upper half and an unsigned
lower half (17 bits with a zero sign bit), so every multiply is 16x16 (17x16
for the lower half) in a stage of its own. The next stage joins the halves,
and the stage after that forms the complex parts. Downstream the parts are 16
bits wide, the multiply is whole, and the join stage is kept as a plain
register so both directions have one latency.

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
   * - c4 to c6
     - partial products, joined products, complex parts (lane 0 and 1, first half)
   * - c7
     - terms 0 and 1 added
   * - c8
     - term 2 added to the own term with the rounding half
   * - c9
     - both sums added (up to PART_WIDTH + 19 bits)
   * - c10
     - shift by 14, saturate, SAT pulse of the line
   * - c11
     - tone pushed into the output FIFO
   * - c6
     - direct-path and pattern reads of an upstream sync tone
   * - c8 to c10
     - D and signs captured, terms of ``-D x`` negated, added
   * - c11, c12
     - ``z - D x`` and its 32-bit saturation
   * - c13
     - error write to the update unit
   * - c14
     - done pulse after the last tone of a finished upstream sync set

Every adder stage holds one add of at most 51 bits, and every multiply stage
one 17x16 multiply, for the 2,573 ps clock.

Upstream sync errors
~~~~~~~~~~~~~~~~~~~~

The direct-path and pattern reads of a sync tone are issued six cycles after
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
it there. The last member frees the slot. A set whose later members were
dropped by a flush keeps its slot until the turn of the allocation comes back
to it, because the slots are taken in turn. The buffer never holds more than
four sets, so a live slot is never reused.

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

Upstream, the set's last member (``set_last``) pulses ``mat_upd_done_valid``
14 cycles after its last buffer read, one cycle after its last error write.
The payload is ``{skipped, complete, count, cfg}``. A set is skipped when its
first member is taken while any of these hold:

* ``upd_mat_busy`` is high;
* an earlier complete sync set that forms errors has not yet sent its done
  pulse;
* that pulse was sent less than four cycles ago, to cover the cycle the
  update unit takes to raise its busy flag.

An incomplete sync set makes no update, so it holds nothing back. Its errors
cannot spoil those of a later set either, because every line sends its member
of the earlier set first.

A skipped set forms no errors and reads no direct-path estimates, but it still
sends its done pulse, so the update unit can count it.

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
* Sync sets that overlap in the order, which only happens with a period below
  about four sets and lines out of step, are handled by the skip rule above,
  so no set's errors overwrite those of a complete set the update unit has
  not read.
* A complete sync set whose later members were flushed never sends its done
  pulse. We let it go when its slot is taken again, eight sets later, and the
  sync sets in between are skipped.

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
   * - buffer read to SAT pulse
     - 11 cycles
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

Synthesis of each instance alone, at the slow corner with the block's
constraints, gave these figures. Both meet the 2,573 ps clock, and the
critical path is a lane's complex sum (upstream) or a lane multiply
(downstream).

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
   * - upstream (32-bit parts)
     - 20,628
     - 4,633
   * - downstream (16-bit parts)
     - 14,126
     - 3,817

Downstream keeps no set state, because only the first member of a sync set
needs its sync state there, for the table entry.

What the matrix adds to the specification
-----------------------------------------

The interface specification leaves these points open, and we decided them as
follows.

* The head can be taken in the cycle of the previous symbol's last read.
* The sync reference moves when a set's first member is taken by the matrix,
  which is when its first tone starts to be sent.
* A sync set is skipped under the three conditions above, not only while the
  update unit is busy.
* Done pulses are sent for every upstream sync set, skipped or incomplete.
* A window write to the pattern answers with a pulse whose data is not
  defined.
* The sync table entry reads as valid only for the count that was asked for.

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
exactly two cycles. It checks every output tone, SAT pulse, read row, error,
done pulse and its cycle, the reference after every cycle, the sync table and
the pattern ports. ``make unit-vec_matrix`` runs it in the simulator and in
Verilator.
