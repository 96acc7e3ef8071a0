Framer buffer
=============

The framer buffer (``gmb_frm_buffer``) sits between the TEQ and the FFT
engine. It takes the TEQ's kept samples, stores each admitted symbol in its
line's region of one buffer RAM, and sends whole symbols to the FFT engine in
commit order, two samples per beat. It also holds the reference-symbol RAM
and sends a line's reference symbol when control asks for it. The buffer never
counts symbol timing itself. Every decision is taken from the sample tags that
the timing stage attached, so the buffer and the other units cannot disagree
about where a symbol starts.

The unit is split into five files:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``gmb_frm_buffer``
     - buffer RAM and its port registers, event outputs, wiring
   * - ``gmb_frm_buffer_write``
     - sample serializer, pairing, admission, commit, region pointers, drops
   * - ``gmb_frm_buffer_queue``
     - commit queue, per-line committed counts, reference send requests
   * - ``gmb_frm_buffer_read``
     - queue head decision, read engine, prefetch FIFO, AXI output register
   * - ``gmb_frm_buffer_ref``
     - reference RAM and its port arbiter with the table window

Memory organization
-------------------

The buffer RAM is one ``gmb_ram_sp`` of 48-bit words. Each line owns a region
of N_max words, which is 2 x N_max samples, so a line can hold two symbols of
the largest size or many small ones. Word w of a symbol holds kept sample 2w
in bits [23:0] and sample 2w+1 in [47:24], which is exactly the layout of one
FFT beat. The read side therefore needs one RAM read per beat.

.. list-table::
   :header-rows: 1

   * - RAM
     - CPE
     - Line card
     - Address
   * - Buffer, 48-bit words
     - 16,384 words
     - 4 x 8,192 words
     - {line, word offset}
   * - Reference, 32-bit words
     - 8,192 words
     - 4 x 4,096 words
     - {line, word index}

In the CPE the line bits vanish from the address, because there is only one
region.

Write side
----------

The buffer must accept every TEQ beat, and it has no way to slow the TEQ down.
Only kept samples matter to it, and they are handled one per cycle. When a CPE
beat carries two kept samples, the second one waits a cycle in a spill
register. This relies on the input contract (a two-sample beat at most every
8 cycles in the CPE, a one-sample beat at most every 2 cycles in the line
card), and the checker asserts that a spilled sample never meets the next
beat. A sample slot whose tag has ``keep`` low is ignored, so the unused
second slot of a line-card beat must carry ``keep`` low.

The RAM has no write mask, so we cannot write one 24-bit sample at a time.
Each line instead keeps its even sample in a hold register until the odd
partner arrives, and then writes both as one word. The pairing is counted from
``first_kept``, which is always sample 0. A symbol can start on either sample
of a CPE beat, for example after a slip with no cyclic extension, in which
case one beat carries the last sample of one symbol and the first of the next.
Each kept sample produces at most one word, so the buffer makes at most one
RAM write per cycle. The write is registered and reaches the RAM one cycle
after the sample is processed.

Region pointers and admission
-----------------------------

Each line keeps three values, all in words and wrapping modulo N_max:

.. list-table::
   :header-rows: 1

   * - Value
     - Meaning
   * - write pointer
     - next word of the open symbol
   * - commit pointer
     - end of the last committed symbol, start of the open one
   * - free words
     - region words not holding committed data (N_max after reset)

The read side keeps the fourth value, the read pointer, which is the start of
the line's oldest committed symbol that has not yet been started or skipped.
The words between the read pointer and the commit pointer belong to committed
symbols, and the free space is always the one piece that runs from the commit
pointer round to the oldest symbol still in the buffer. At most six data
symbols of a line hold words at one time: four waiting and two being sent
(the engine can start a symbol while the last beats of the previous one are
still in the prefetch FIFO).

At a sample with ``first_kept`` the symbol is admitted when both hold:

* the free words are at least N/2 (N from the tag's ``log2n``),
* the line has fewer than four committed symbols waiting to be sent.

Otherwise the symbol is dropped. Nothing of it is written, because every later
sample of the line is ignored until the next ``first_kept``. A ``first_kept``
that finds the line still open first rewinds the write pointer to the commit
pointer and counts the open symbol as a drop. A rewind and a refusal can both
fall on one sample (for example, an abandoned 512-point symbol followed by a
16,384-point symbol with no room), so drops are kept in a small owed count and
paid out as one ``sym_drop`` pulse per cycle.

At ``last_kept`` the final word is written and the symbol is committed: the
commit pointer moves to the end of the symbol, the free words drop by N/2, and
a descriptor-shaped entry goes into the commit queue. ``buf_ctl_commit_valid``
follows one cycle later.

Example: in the CPE (N_max = 16,384 words per region) a line running
N = 16,384 has room for two symbols. With the FFT engine stalled, symbol 0 is
committed at words 0 to 8,191 and symbol 1 at 8,192 to 16,383. Symbol 2 then
finds no free words and is dropped whole. When symbol 0 has been sent, 8,192
words come back, and the next symbol to start is admitted at word 0.

The free words only decide admission. We keep them as a counter, rather than
as the difference of two pointers, so the admission compare needs no
subtraction in the same cycle. A commit and up to two releases can change the
counter in one cycle.

Commit queue
------------

The commit queue is one ``gmb_fifo`` of 4 x NUM_LINES entries shared by all
lines, in commit order. An entry is a ``gmb_desc_t`` (line, log2 N, epoch,
symbol tag). It has no region start. A line's symbols leave the queue in
order, so the read pointer always points at the head entry's data.

Each line counts its entries in the queue, from the push until the read side
pops the entry to start or skip it. Data symbols and reference symbols both
count, and a data symbol is admitted only while its line's count is below
four. A symbol that has started no longer counts, because its descriptor now
sits in the FEQ's descriptor FIFO. The queue therefore never holds more than
four entries of a line, and it cannot fill. The checker asserts this.

Example: a line sends a 16,384-point symbol, which takes about 8,200 cycles,
and then runs 512-point symbols, which commit about every 2,700 cycles in the
CPE. Three of them commit while the large one is still going out, and the
fourth is still admitted, since the large one is no longer waiting.

Reference symbols
-----------------

``ctl_line_cmd[l].ref_send`` latches the line's reference entry at once: the
current generation and ``log2n`` from ``tim_ctl_status[l]``, the epoch, and the
line's reference count as the sequence number. The count then increments, so
every command takes one number, also when a soft reset later cancels it.
``buf_ctl_ref_pending[l]`` rises with the command.

The entry is pushed into the commit queue in a cycle with no kept sample in
the write stage, which keeps the push port free for commits and keeps the
count check clear of a sample that is opening a symbol. It also waits while
the line's count plus its open symbol would reach four. The open symbol
counts here because it was admitted against a count that did not include the
reference. Several waiting lines are served lowest line first.

Read side
---------

Each cycle the read side looks at the head of the commit queue:

* If the entry's generation differs from ``tim_ctl_status[l].gen``, or the
  line gets a soft reset in this very cycle, the entry is stale. It is popped
  without sending, and a data entry gives its words back. A stale data entry
  waits until the line's symbols that are still being sent have gone out,
  because its words must come back after theirs to keep the free space in one
  piece.
* Otherwise, when the read engine is idle and ``feq_buf_desc_ready`` is high,
  the entry is popped and started. ``buf_feq_desc_valid`` pulses with the
  entry as the descriptor, so a descriptor is pushed only when the FEQ has a
  slot.

The read engine issues one RAM read per cycle for the N/2 words of the
symbol, from the read pointer (data) or from word 0 of the line's reference
window (reference). The data goes into a 4-entry prefetch FIFO and from there
into the AXI output register. The engine issues only while the prefetch FIFO
has a place for every read in flight, so backpressure on ``m_fft_tready``
stops the reads and no read data is lost.

The buffer RAM has one port, and a write always wins it. The read engine loses
that cycle and issues in the next one. Writes come at most every other cycle
(line card) or one in eight cycles (CPE), so the engine still gets at least
half of the cycles. The prefetch FIFO smooths this, and the output runs at one
beat per cycle while the engine is ahead. A reference read loses its cycle in
the same way to a table access.

Every input of the buffer RAM (enable, write enable, address and write data)
comes straight from a register, because in the line card each address bit
drives 32 macros. The port mux therefore sits in front of these registers, and
the read engine decides each buffer read one cycle ahead: it takes the write
that the write side is about to register and the prefetch room of the next
cycle, counting the read it issues now and the beat leaving the FIFO now. The
RAM sees every access in the same cycle as it would behind a plain mux, so
nothing of this is visible at the ports. Reference reads are still decided in
their own cycle, because a table access can take the reference RAM at once.

Beats of one symbol leave back to back in the stream order. The engine starts
the next symbol only after it has issued every read of the current one, so
symbols never interleave. ``m_fft_tid`` is the line and ``m_fft_tuser`` is the
symbol tag in [25:5] and log2 N in [4:0], both constant through a symbol. A
reference sample goes out in bits [23:8] of its 24-bit sample with [7:0] zero.

After the last beat has been accepted, the symbol is released: a data symbol
gives its N/2 words back and pulses ``sym_sent``, and a reference symbol pulses
``ref_sent`` and clears ``buf_ctl_ref_pending``. The buffer drives the timing stage's event fields (``stuff_refused``,
``bank_switched``, ``offset_applied``, ``frame_applied``) as zero.

Reference RAM and table window
------------------------------

The reference RAM holds N_max/2 words per line, two 16-bit samples a word,
sample 2w in [15:0]. Control reaches it through the ``ref`` table window,
where the entry is the word index in the line's window. A table access takes
the RAM port in the cycle it arrives. It is acknowledged two cycles later,
with the read data for a read. The request is held until that
acknowledge, so the arbiter marks itself busy from the access to the
acknowledge and serves each request once. Control refuses writes to a line
whose reference symbol is pending, so a reference symbol never sees its data
change while it is sent.

The arbiter serves the table first and the framer's read engine after it. A
second reader (the correlator) will join behind the table as one more
requester with its own grant.

Soft reset
----------

A soft reset of line l (``ctl_line_cmd[l].soft_reset``) acts at once in all
three parts:

* The write side abandons the open symbol. The write pointer goes back to
  the commit pointer, and the abandoned symbol counts as a drop.
* The queue cancels a reference that has not started. It clears the pending
  flag and the wait for a push. An entry already in the queue has the old
  generation and is skipped later.
* The read side leaves a symbol that has started alone, and it is sent to its
  end with the old generation. Entries of the old generation are skipped when
  they reach the head.

Samples of the old generation can still arrive from the TEQ pipeline after the
soft reset. They are treated like any other samples, and a symbol that they
complete is skipped by the read side, because its generation is stale by
then. The unit expects the generation in ``tim_ctl_status`` to step on the
edge after the soft reset command, and the checker asserts this.

Global reset empties the queue, the FIFOs and the pointers and clears the
reference counts. RAM contents are kept.

Latency
-------

The figures below are counted from the pipeline registers, with an idle read
engine, a ready FFT engine and no write in the way.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - kept sample on ``teq_buf_valid``
     - its word written to the RAM
     - 2 (3 for the second sample of a CPE beat)
   * - ``last_kept`` on ``teq_buf_valid``
     - ``buf_feq_desc_valid``
     - 2
   * - ``last_kept`` on ``teq_buf_valid``
     - first beat valid on ``m_fft_tvalid``
     - 6
   * - last beat accepted
     - ``sym_sent`` or ``ref_sent``, space given back
     - 1
   * - ``ref_send`` with an idle queue
     - ``buf_feq_desc_valid``
     - 2
   * - table request
     - ``ref_ctl_tbl_ack``
     - 2

Ports
-----

The ports are those of the instance in ``gmb_eq_core``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``teq_buf_valid``, ``teq_buf_beat``
     - in
     - tagged TEQ beats, always accepted
   * - ``ctl_line_cfg``
     - in
     - not used by the buffer
   * - ``ctl_line_cmd``
     - in
     - ``soft_reset`` and ``ref_send``
   * - ``tim_ctl_status``
     - in
     - ``gen``, ``log2n`` and ``epoch`` per line
   * - ``m_fft_*``
     - out, ``tready`` in
     - FFT out stream
   * - ``buf_feq_desc_valid``, ``buf_feq_desc``, ``feq_buf_desc_ready``
     - out, out, in
     - descriptor push at the start of each symbol
   * - ``buf_ctl_commit_valid``, ``_line``, ``_tag``
     - out
     - data symbol committed
   * - ``buf_ctl_event``
     - out
     - ``sym_drop``, ``sym_sent``, ``ref_sent``
   * - ``buf_ctl_ref_pending``, ``buf_ctl_ref_count``
     - out
     - reference state per line
   * - ``ctl_ref_tbl_valid``, ``ctl_tbl_req``, ``ref_ctl_tbl_ack``, ``ref_ctl_tbl_rsp``
     - in, in, out, out
     - reference table window

The parameter ``DESC_DEPTH`` is not used by the buffer, because the FEQ's
ready gates every descriptor push.

Checker
-------

``gmb_frm_buffer_chk`` is bound to every instance. It keeps its own record of
each line's committed symbols, identified by generation and sequence number,
and it checks the following.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_fft_last_at_length``
     - TLAST exactly on beat N/2 of every symbol
   * - ``a_fft_symbol_fields_stable``
     - TID and TUSER constant within a symbol, so symbols never split
   * - ``a_fft_payload_held``
     - payload stable while TVALID is high and TREADY low
   * - ``a_desc_only_when_ready``, ``a_desc_before_symbol``, ``a_desc_matches_symbol``
     - one descriptor per symbol, pushed only when ready, in symbol order
   * - ``a_committed_limit``
     - at most four committed symbols per line waiting to be sent
   * - ``a_write_needs_open``
     - a dropped or abandoned symbol writes nothing
   * - ``a_region_no_overrun``
     - no write lands on a committed symbol that has not left
   * - ``a_commit_queue_room``, ``a_prefetch_room``
     - the internal FIFOs never refuse a push
   * - ``a_spill_before_next_beat``
     - input contract on two-sample beats
   * - ``a_table_ack_bound``
     - table acknowledge within 16 cycles
   * - ``a_soft_reset_generation``
     - the status generation steps on the edge after a soft reset
