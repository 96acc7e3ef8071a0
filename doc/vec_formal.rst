Vectoring formal proofs
=======================

We prove the ordering and accounting rules of the vectoring block on its
units at small sizes, because the top-level tests reach only the states that
their traffic happens to make. Four sets cover the buffer, the coefficient
row store, the downstream report samples of the update unit and the sync
tracker. The store, the update unit and the sync tracker have unbounded
proofs. The buffer is too large for an unbounded proof at any size that its
RTL allows, so its order and offer properties are bounded runs from reset,
and only its write queue has an unbounded proof.

Each set has a folder ``dv/formal/vec_<name>`` with its harness modules and
one ``.sby`` file. A harness instantiates the RTL unchanged, states the
environment as assumptions on the free inputs and writes each property as an
immediate assertion. RAM wrappers are cut points (their read data is free),
and where a property depends on the stored rows the harness gives that read
data the behavior of a RAM of the few addresses in use. The same properties
are written as concurrent SVA in the checkers listed at the end, which are
bound to the same modules in simulation.

Results
-------

.. list-table::
   :header-rows: 1

   * - Set
     - Design and size
     - Method
     - Result
     - Run time
   * - ``vec_sync``
     - ``gmb_vec_sync`` (upstream), sync period 0 to 5, steps of 0 to 4 set
       indexes between sets, full 16-bit set index
     - k-induction, k = 10
     - proved
     - 36 s
   * - ``vec_update``
     - ``gmb_vec_update_ds``, report queue of 2 samples
     - PDR
     - proved
     - 9 s
   * - ``vec_coef``
     - ``gmb_vec_coef_store`` with ``gmb_vec_coef_pend``, 2 pending slots,
       2 rows, all three sources and the matrix reads
     - k-induction, k = 4
     - proved
     - 91 s
   * - ``vec_buffer`` (``order``)
     - ``gmb_vec_buffer`` with its banks and sets, symbols of 1 to 8 tones,
       set sizes of 2, 4 and 8 tones, set time-out of 6 cycles, flush
       commands and the matrix drop count free
     - bounded, 12 cycles
     - no failure within 12 cycles of reset
     - 123 s
   * - ``vec_buffer`` (``progress``)
     - as above
     - bounded, 12 cycles
     - no failure within 12 cycles of reset
     - 56 s
   * - ``vec_buffer`` (``queue``)
     - ``gmb_vec_buffer_banks``, write queue of 16 entries
     - PDR
     - proved
     - 8 s

Run times are the wall-clock times of one ``make -j2`` run of the four sets
on the shared machine, so they vary with its load. The three tasks of
``vec_buffer`` run at once, so the set takes as long as its ``order`` task
(between 70 s and 3.5 minutes in our runs, and ``queue`` alone takes 8 s on
an idle core). Every set stays well inside the 900 s limit of the target.

Each set was also run once against a copy of its RTL with one fault put in,
to make sure that its properties can fail. Every copy failed.

.. list-table::
   :header-rows: 1

   * - Set
     - Fault
     - Failing assertion
   * - ``vec_sync``
     - the sync count of a set steps one too far when the head index is
       0xFFFF
     - the sync count of the head set
   * - ``vec_update``
     - a sample closed incomplete also raises the out-of-band pulse
     - one pulse a cycle
   * - ``vec_coef``
     - an update request is taken while its row has a change pending
     - the rows of two pending slots differ (the shadow check follows)
   * - ``vec_buffer`` (``order``)
     - the head's tone count is handed over with its low bit set
     - the tracked symbol's tone count
   * - ``vec_buffer`` (``order``)
     - a drop in the cycle that takes the TLAST of a discarded symbol keeps
       discarding, so the next symbol is lost
     - the tracked symbol's tone count
   * - ``vec_buffer`` (``order``)
     - the matrix's drop count is not added to the pending pulses
     - the flush-drop pulses owed
   * - ``vec_buffer`` (``progress``)
     - the offer property without its exemption of the flush command cycle
     - the offer of a stored head

The last row puts the fault in the property instead of the RTL. Its failure
at step 4 shows that the proof reaches a flush command in the cycle after a
head becomes due.
   * - ``vec_buffer`` (``queue``)
     - the harness lets the matrix read in back-to-back cycles
     - the one-cycle wait of the write queue head

Properties
----------

.. list-table::
   :header-rows: 1

   * - Set
     - Property
     - Checker assertion
   * - ``vec_buffer``
     - Every symbol taken on ``s_*`` is handed to the matrix at most once and
       in arrival order. A tracked symbol, picked freely at its first tone,
       is handed over only after every symbol that arrived before it, with
       its own TID, TUSER and tone count. Its TLAST is the beat that closed
       that tone count.
     - ``a_buffer_handoff_owed``, ``a_buffer_handoff_order``
   * - ``vec_buffer``
     - A ``flush_drop`` pulse leaves in every cycle while pulses are owed and
       in no other. One pulse is owed for every symbol taken on ``s_*`` and
       not handed to the matrix when a drop happens, and one for each symbol
       counted on ``mat_buf_flush_drop``.
     - ``a_buffer_flush_drop_paid``
   * - ``vec_buffer``
     - Once the head symbol is decided, its tones are in the banks and, for a
       member, its set has closed with every member stored,
       ``buf_mat_sym_valid`` is high the next cycle, unless that cycle holds
       a flush command or a flush is busy. The command withdraws the offer
       in its own cycle, one cycle before the busy flag rises.
     - ``a_buffer_head_offered``
   * - ``vec_buffer``
     - A write at the head of the bank write queue waits at most one cycle,
       because the matrix reads at most every other cycle.
     - ``a_buffer_write_wait``
   * - ``vec_buffer``
     - A decided head whose set has closed is offered within 36 cycles
       (simulation only, see below).
     - ``a_buffer_head_bound``
   * - ``vec_coef``
     - No accepted change to a row is lost. Whenever no change to a row is
       pending, the RAM row equals a shadow row that takes every accepted
       WRITE, SUB and CLEAR, from the window, the update unit and the clear
       engine, in acceptance order. Every window answer carries the row as
       its own request left it, in request order.
     - ``a_coef_row_written``, ``a_coef_answer``, ``a_coef_answer_retires``
   * - ``vec_update``
     - Every report sample taken on ``s_err`` raises exactly one of the
       applied and dropped pulses, on its own line, in arrival order. No
       cycle has two pulses, and a sample never leaves the unit without one.
     - ``a_report_one_line``, ``a_report_one_kind``, ``a_report_none_lost``,
       ``a_report_line``
   * - ``vec_sync``
     - The sync reference equals a shadow that moves one set index at a
       time, wrapping the phase at the period and counting the wraps, across
       the wrap of the 16-bit set index. The phase and count offered for the
       head set are the shadow's.
     - ``a_sync_reference``, ``a_sync_result``, ``a_sync_take_ready``

Sizes and limits
----------------

The buffer has no size parameter. Its 16 slots, 8 sets and 8,192-tone line
areas are fixed, so the harness keeps the symbols short (at most 8 tones,
set sizes from ``log2n`` of 2 to 4), zeroes the set offsets, fixes the
time-out at 6 cycles and ties the tone data off. Even so, the unrolling grows
quickly, and 12 cycles is the depth that stays within a few minutes. The
``order`` task was also run once to 14 cycles, which passed in 6 minutes,
before flush commands were free. Within 12 cycles only the first few symbols
after reset reach the matrix, so the order property is exercised on a few
symbols and sets only.

A flush command may come in any cycle after reset, so commands during a busy
flush and in the drop cycle are covered. ``mat_buf_flush_drop`` is zero except
in the cycle after a command, where it is free up to the number of symbols
handed since the command before, because the matrix counts each symbol it
took once. The matrix may mark any of its reads as the last, which covers the
early last read of a flush and more. A drop forgets the symbols owed to the
matrix, and a tracked symbol that was dropped is no longer checked.

The progress of the buffer is split so that each part can be shown. The
write queue part is an unbounded proof on the banks alone. The offer of a
stored head is a bounded run of the whole buffer. The 36-cycle bound from a
decided head follows from the two (16 queued writes at 2 cycles each, then
the slot flag and the offer, with a small margin), and it is checked only in
simulation.

The coefficient store set uses 2 pending slots instead of 4 and restricts
every row address to rows 0 and 1, so that the shadow and the RAM model stay
small. The update unit only sends SUB requests, so the harness sends no READ
from it. The checker twin of the store cannot know the RAM's contents after
reset, so it learns a row from its first write and checks every later change
of that row.

The update set proves the downstream path only. The upstream walk has no
report samples and is not covered. The pilot bits are tied off in it,
because they do not affect a sample's fate. A sample is shown never to leave
without its pulse, but that it leaves at all is not proved, because it
waits on the coefficient store's ready.

The sync set runs the upstream instance, whose pattern RAM is a cut point.
The shadow reference moves at most 4 indexes between sets, so that it can
step one index at a time. The checker twin computes the same reference from
the division that the interface specification gives, for any step.

The induction of ``vec_coef`` needs helper invariants on the pending list,
the read-modify-write pipeline, the head copies that are loaded a cycle ahead
and the row values before each change. The
helper invariants of ``vec_sync`` describe the restoring division round by
round. They are assertions of the harness too, so the proofs also show that
they hold.

Checkers
--------

The concurrent twins are in checker files of their own, bound to the same
modules as the harnesses.

.. list-table::
   :header-rows: 1

   * - File
     - Bound to
   * - ``dv/chk/gmb_vec_buffer_formal_chk.sv``
     - ``gmb_vec_buffer``
   * - ``dv/chk/gmb_vec_coef_formal_chk.sv``
     - ``gmb_vec_coef_store``
   * - ``dv/chk/gmb_vec_update_formal_chk.sv``
     - ``gmb_vec_update_ds``
   * - ``dv/chk/gmb_vec_matrix_formal_chk.sv``
     - ``gmb_vec_sync``

The block's checker list names these files, so every top-level test of the
block runs with them bound, and every one passes. To see that they are bound
and active, the buffer's head bound was lowered to 0 in a copy, and
``vec_smoke`` then failed on ``a_buffer_head_bound`` in both buffers.
