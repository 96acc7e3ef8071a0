Gambrel-VX buffer
=================

Each direction has one buffer (``gmb_vec_buffer``). It takes the symbols of
all four lines from one AXI4-Stream input, keeps them in their arrival order,
groups the symbols of vectored lines into sets, and hands the matrix one
symbol at a time, together with the tones of the other members of its set.
The upstream instance stores 2 x 32-bit tones and a 21-bit TUSER with the
reference bit, the downstream one 2 x 16-bit tones and a 16-bit TUSER.

The buffer is three modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gmb_vec_buffer``
     - input classification, slots, arrival order, line areas, hand-off,
       flush and events
   * - ``gmb_vec_buffer_sets``
     - the set table, closure and MISSING
   * - ``gmb_vec_buffer_banks``
     - the write queue, the four line banks and the matrix read path

Storage
-------

Every line has its own bank, a ``gmb_ram_sp`` of 8,192 words of 2 x
``PART_WIDTH`` bits (``VecAreaTones``), so the matrix can read tone k of all
four lines in one cycle. A bank is a ring allocated in tones. Each line keeps
a write pointer and a count of the tones in use. A symbol takes the next run
of tones from its first tone on, so a line at N = 512 uses 256 words per
symbol and a line at N = 8,192 uses 4,096.

Every symbol also takes one of 16 slots from its first tone until its storage
is given back. The slot holds the line, TUSER, the tone count, the area base,
the set index and the symbol's state (decided, member, stored, freed). A
16-entry FIFO of slot numbers keeps the global arrival order, and one FIFO per
line keeps that line's slots in area order.

Tones do not go to the bank in the cycle they arrive. They wait in a 16-entry
write queue with their line, address and slot, and the head of the queue is
written in the first cycle its bank has no read. Reads come at most every
other cycle, so the queue drains at least one tone every two cycles, and at
one tone per cycle while the matrix is idle. A symbol is marked stored when its
last tone leaves the queue.

Input
-----

``s_tready`` is high unless one of these holds:

* the buffer is in reset or a flush is busy;
* the write queue is full;
* the tone cannot be stored.

A tone cannot be stored when its line's area holds 8,192 tones, when it is the
first tone of a symbol and all 16 slots are taken, or when it is the first
tone of a symbol that would open a set while four sets are open (see
`Sets`_). A plain symbol, or one that joins a set that is already open, never
waits for the set table. Tones past the 4,096th of a symbol are not stored and never stall for room.
Only these three reasons count as a stall for the closure of the head's set,
never a full write queue or a flush.

``s_tready`` depends on ``s_tid`` and ``s_tuser`` of the first tone, through
the set lookup and the stall terms. To keep the subtraction of ``SET_OFFSET``
off that path, the lookup tests whether an entry's index plus the line's
offset equals ``s_tuser[15:0]``. Each bit is checked against the carry that a
match of the bits below implies, so the 20 tests need no adder. The compare
with the last closed index works the same way. Each line's offset plus the
last closed index is summed ahead of the ``s_tid`` select, and the sign of
``s_tuser[15:0]`` minus that sum comes from a compare of the low 15 bits.

Classification at the first tone
--------------------------------

The set index is ``s_tuser[15:0] - SET_OFFSET[s_tid]`` (mod 2^16), with the
offset as it stands in that cycle. A symbol is vectored when its line is in
the captured mask of the open set with its index, or, when no open set has the
index, in ``VEC_MASK``. The first tone puts the symbol in one of four classes:

.. list-table::
   :header-rows: 1

   * - Case, first match wins
     - Class
   * - upstream reference bit set, or not vectored
     - plain
   * - the index is not newer than the last closed index
     - late
   * - an open set has the index and a member of the line
     - late
   * - an open set has the index
     - candidate of that set
   * - otherwise
     - candidate of a new set, which opens in this cycle

The compare with the last closed index comes before the lookup. A set that is
still open but older than a set that closed (it waits for a line that dropped
its symbol) therefore takes no further member, and it leaves at its time-out
or on a stall.

A new set captures ``ctl_buf_cfg`` as it stands in the cycle of that first
tone. The configuration seen by the buffer in a cycle is the one before any
register write that the control unit takes in the same cycle, so the meeting
rule of the interface specification holds.

Decision at the last tone
-------------------------

At the last tone the symbol's tone count is known. A candidate becomes a
member when its set is still open at the start of that cycle (or was opened
by this very symbol) and the count equals N/2 of the set's captured
``log2n``. The events of a symbol are raised one cycle after its last tone:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Event
   * - late class, or a candidate whose set closed while it arrived
     - LATE of its line
   * - a candidate of an open set with the wrong count
     - SIZE of its line
   * - any symbol over 4,096 tones
     - SIZE of its line
   * - plain, or member
     - none

A late symbol that is also cut counts in LATE and in SIZE. A candidate that is
cut counts SIZE once. The set of a candidate with the wrong count stays open.

A symbol that ends at its first tone cannot be a member, but it can still
raise SIZE. Its set is open (it found it or opened it), so its check takes a
one-tone flag of the set's captured ``log2n``, or of ``ctl_buf_cfg`` for the
set it opens, and needs no size mux behind the lookup. A longer symbol takes
its set's size from the registered entry.

Sets
----

The set table has 20 entries, and at most four of them are open sets. An
entry holds the index, the captured configuration, the open flag, the mask of
lines with a member, each member's area base, the count of members not yet
handed to the matrix, a flag for the first member handed, and the age of the
set in cycles. A closed set keeps its entry until its members have been read.
Complete and closed sets do not count against the four, so a symbol that
would open a set stalls only when four sets are open.

We size the table so that it cannot run out while a slot is free. Every entry
is either open, closed with at least one member that still holds a slot, or
closed without a member (given back in the next cycle). With a slot free at
most 15 slots are held, so at most 15 closed sets have members, and the open
sets together with the memberless sets that closed in the cycle before are at
most four. The first tone of a late candidate whose set timed out while it
arrived keeps one more entry, but that candidate holds a slot of its own
without being a member. Twenty entries therefore always leave one free. For
example, one vectored line of one sends sixteen symbols behind a slow matrix.
Each symbol completes its own set, and a table of eight entries would stall
the ninth symbol although no set is open. A full table (all 20 entries
taken) still stalls a new set and closes the oldest memberless set, but it
needs all 16 slots held, so the slot stall comes first.

An open set closes in the cycle where one of these holds:

* it is complete, so every line of its captured mask has a member, including
  a member decided in this cycle;
* ``SET_TIMEOUT`` is not 0 and the set opened at least ``SET_TIMEOUT`` cycles
  ago (the time-out uses the register's current value);
* the input stalls for storage (see `Input`_), the matrix is reading no
  symbol, and the head (the oldest symbol not handed to the matrix) is a
  member of this set;
* the first tone of a symbol that would open a set stalls on four open
  sets, the matrix is reading no symbol, no set holds the head, and this is
  the oldest open set and it has no member.

The stall rule waits for the matrix to finish its reads because the
specification's head is the next symbol to begin at the output. A symbol that
the matrix has taken may not have begun yet, and it stays that head until it
has. Once its reads are done it has begun, so from then on the oldest symbol
not handed is the head on both counts. A stall that lasts through the reads
closes the same set, only later. A candidate that is still arriving does not
hold the head, because it is not yet a member.

The last rule is our addition. Without it, four sets opened by symbols of the
wrong size would hold the table for good while ``SET_TIMEOUT`` is 0, because
a set without a member never holds the head. An open set that has a member
always has that member waiting in the arrival order, so it reaches the head
and closes by the stall rule.

A complete set counts as closed for the late compare. The last closed index
is the newest index among the sets that close in a cycle, and it only moves
forward, so a set that times out after a newer one completed does not make
the indexes in between look new again. A flush or a reset forgets it, and
nothing is late until the next closure.

Because ``LOG2N`` is 9 to 13, a member has at least 256 tones and never ends
at its first tone. A set therefore never closes in the cycle it opens, and the
closure logic works from the registered entries.

The input can add at most one closure in a cycle: a member's join at its last
tone, a stall closure of the head's set, or the closure of the oldest
memberless set on a full table. These never meet. A join needs a tone that is
taken and is not a first tone, a stall closure needs a refused tone, and the
last two differ in whether a set holds the head. We therefore work out four
cases side by side (no closure from the input, and one for each kind), each
with its closing sets, its newest closed index and its MISSING counts, all
from registers. The input only picks a case, so the set lookup of a first
tone reaches ``last_closed_q``, the open flags and the MISSING counters
through a four-way select. The order between every two entries (which index
is newer) is kept in flops too, and is read only for valid entries. In the
cycle after an entry opens, its row and column come from compares of the
registered indexes and are then stored, so the arriving index feeds only the
lookup. For example, when entry 3 opens at index 0x0102, the next cycle
compares 0x0102 with the index of every other entry, uses the results as row
3 (0x0102 is newer) and column 3 (the other index is newer), and stores them.

A member decided in the cycle of a time-out still joins, so a set whose last
member arrives in that cycle is complete. At each closure every line of the
captured mask without a member raises MISSING. This includes a set that never
got a member because its first symbol failed the size check. MISSING pulses
leave one per line and cycle, one cycle after the closure, and queue up in a
small counter when two sets that lack the same line close together.

An entry is given back in the cycle after its closure when the set has no
member, and otherwise once the storage of its members has been freed. An
entry named by the candidate that is still arriving is kept until that
symbol's last tone, so its lookup stays valid.

A set id is 5 bits wide and can name 32 entries, but the table has 20. The
buffer only ever hands out the id of a real entry. Still, the set field of a
slot that was never written, or of the head while the arrival order is empty,
can hold an id from 20 to 31, and the head logic reads the table with it in
every cycle. We therefore tie ids 20 to 31 to a closed set with no member,
nothing stored, and a zero configuration, base and member count. Every read
of the table then has a defined value, where an id past the end would
otherwise leave synthesis free to return anything and give the equivalence
check an undefined reference. The extra entries are constants, so no compare
or mux level is added to the read paths.

Hand-off to the matrix
----------------------

The head is the oldest slot in the arrival order. It is offered on
``buf_mat_sym_valid`` when all of these hold:

* its last tone has arrived and is in its bank;
* it is not a member, or its set has closed and every member of the set is in
  its bank;
* no flush is busy.

The offered symbol is registered and holds until ``mat_buf_sym_ready``, except
at a flush (see `Flush`_). The next head is offered while the matrix still
reads the current symbol, so the matrix can work out its sync state ahead. The matrix must take it in the
cycle of its last read request of the current symbol or later, never before,
because the buffer keeps the read context of one symbol only. The free of the
current symbol works from copies taken at its last read, so a hand-off in
that very cycle is safe.

.. list-table::
   :header-rows: 1

   * - Field
     - Member
     - Not a member
   * - ``line``, ``user``, ``tones``
     - its own (``user`` zero-extended, ``tones`` at most 4,096)
     - its own
   * - ``in_set``
     - 1
     - 0
   * - ``set_index``
     - the set index
     - its own set index as computed at its first tone
   * - ``present``
     - lines of the set with a member
     - 0
   * - ``complete``
     - ``present`` equals the captured mask
     - 0
   * - ``set_first``
     - no member of the set was handed before
     - 0
   * - ``set_last``
     - no other member of the set waits in the arrival order
     - 0
   * - ``cfg``
     - the set's captured configuration
     - 0

Members of one set can be separated by other symbols in the order, and each
keeps its place.

The head reads its set's open flag, members and configuration from the
registered entries, never from the view that includes a set opening in the
same cycle. A member's set keeps its entry until the member has been read, so
it is never the entry that opens, and the input's lookup stays off the path
into the offered symbol.

Reads
-----

After the hand-off the matrix sends exactly ``tones`` reads, the last with
``mat_buf_rd_last``. A read in cycle t is registered with one address per line
(the member's area base plus the tone, mod 8,192). In cycle t + 1 it reaches
every bank of the read, ahead of any write, and in cycle t + 2
``buf_mat_rd_data`` carries the bank outputs. A member's read returns tone k of
every present member and zero for the other lines. A non-member's read returns
its own tone at its line and zero elsewhere. In every other cycle all lanes
read zero.

At the last read the storage is freed. A non-member frees its own slot. A
member frees nothing unless it is the set's last member, which frees every
member of the set, because each member's output needs the others' tones. A
line gives its storage back oldest first, at most one symbol per cycle, so a
freed symbol behind an older one that is still held waits for it.

From a flush command until its drop the matrix may end the symbol it reads
with ``mat_buf_rd_last`` on a read before the ``tones``-th. It does so when
that symbol has not begun at the output, so the flush drops it. The buffer
takes such a read as the last one. The read context ends and the storage is
freed as above, so a set's last member ended early frees the whole set. The
banks, slots and set entries need nothing more, because the drop follows two
cycles later and clears them all. Without the early end the drop would wait
for up to 4,096 reads of a symbol that is dropped anyway.

Flush
-----

``ctl_buf_flush`` sets ``buf_ctl_flush_busy`` from the next cycle, and the
input stalls. ``buf_mat_sym_valid`` falls in the cycle of the command and
stays low until the drop, so no symbol is handed from the command on. A symbol
offered but not taken is withdrawn, because it is still stored and is dropped
with the rest. Note that the matrix takes the next symbol at the last read of
the current one. Without the low offer in the command cycle, a command that
meets that read would let one more stored symbol out after the flush.

The symbol being read finishes, or ends at an early last read (see
`Reads`_). The drop then waits for ``mat_buf_out_idle``, which the matrix
raises once its pipeline and output FIFO are empty and no closing done is
left, so the symbol being sent has left the output before the input is let
go. In the first cycle with no symbol offered, none read, no free pending
and the matrix idle, the drop happens. Every slot, area, set, queue and the
last closed index are cleared, and ``buf_ctl_flush_done`` pulses. Every
symbol that had not been handed to the matrix counts one ``flush_drop``
pulse, including a symbol that was arriving. If a symbol was arriving, the
input then takes and discards its tones up to TLAST without stalling. A
second drop during that discard does not extend it, even in the cycle that
takes the TLAST. A flush command while busy, or in the drop cycle, has no
effect.

The matrix counts the symbols that it has taken but whose first tone it had
not shown by the cycle before the command. Those symbols are dropped as well, and the matrix
passes their number on ``mat_buf_flush_drop`` in the cycle after the command,
zero in every other cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``mat_buf_flush_drop``
     - ``VecFlushDropWidth`` (4)
     - symbols dropped by the matrix, valid for one cycle
   * - ``mat_buf_out_idle``
     - 1
     - the matrix has no tone in flight or in its output FIFO, reads nothing
       and owes no closing done

The buffer adds that count to its pending ``flush_drop`` pulses in the cycle
it arrives, together with its own count at the drop, and the pulses leave
one per cycle. Every pulse stands for a different symbol. At any time at most
31 symbols can still be counted (16 slots and 15 from the matrix), and any
further symbol arrives later, at one per cycle at most, while the pending
count falls by one per cycle. The 6-bit count therefore never wraps. Members
already handed that the matrix has begun to send are dropped without a
pulse, because they were sent.

For example, take a command in cycle C while the matrix reads the first of
three members and has shown none of it, with the other two stored. The
matrix drives 1 in C + 1 and ends its reads at its next read. The buffer
drops the two stored members two cycles after that read, so ``FLUSH_DROP``
counts three.

Reset
-----

In reset every slot, set, queue, counter and event is cleared and
``s_tready`` and ``buf_mat_sym_valid`` are low. ``s_tready`` is gated by the
synchronized reset, so the input can take a tone in the first cycle after the
release. The banks are not reset.

Timing
------

All figures are in cycles of ``clk`` and hold when the matrix is ready.

.. list-table::
   :header-rows: 1

   * - Path
     - Figure
   * - read request to ``buf_mat_rd_data``
     - exactly 2
   * - last tone of a non-member (write queue empty) to ``buf_mat_sym_valid``
     - 3
   * - last member's last tone (write queue empty) to the set's head offered
     - 3
   * - time-out or stall closure to the head offered, tones already stored
     - 2
   * - each tone ahead in the write queue
     - adds 1 while the matrix is idle, at most 2 while it reads
   * - last read request of a symbol to the next hand-off
     - 0 when the next head is already offered
   * - last read request to the storage given back (oldest of its line)
     - 3
   * - last read request and ``mat_buf_out_idle`` to the drop of a waiting
       flush
     - at most 2 after the later of the two
   * - input rate
     - 1 tone per cycle in bursts of up to 16, and at least 1 tone every
       2 cycles sustained while the area has room

The head is therefore offered at most 3 + 15 = 18 cycles after the set becomes
complete with the matrix idle, and 3 cycles in the usual case of an empty
write queue. At four lines, N = 8,192 and CE = 0 the input brings one tone
every 5.5 cycles on average and the matrix reads one every 2, so the write
queue stays nearly empty. A set takes 4 x 4,096 tones and 32,768 read cycles,
well within the 90,112 cycles of a symbol period, and each line needs at most
two symbols of area, the one being read and the next.

In the whole-block synthesis at the slow corner (``make synth-vec``) the
upstream instance has 37,801 cells, 7,306 of them flops, besides the 32 bank
macros, and the downstream one 35,658 cells with 6,709 flops and 16 macros.
In the synthesis estimate no path from the input ports reaches the set table
late any more. Before the closure cases, the path from ``s_tid`` through the
lookup and the stall closure into ``last_closed_q`` missed by 10 ps inside
the buffer and by 82 ps in the whole block. Now the worst buffer paths are
``s_tready`` and the line area counters from ``s_tid`` (21 ps) and the order
flops into ``last_closed_q`` (23 ps), all in the downstream instance. The
upstream instance is worst at 50 ps, apart from the offered symbol's flops
to the matrix, whose share of that border path is set by the matrix. A register for the
index of the set opened in the cycle before then took the select over the
entries off the order compares, and the whole block meets the clock in the
estimate. In the layouts of the current RTL (``make pnr``) the downstream buffer meets setup at the slow corner with 71 ps and hold at the
fast corner with 9 ps. The upstream buffer meets hold (9 ps) but misses setup
by 147 ps on the path from ``s_tid`` through the set lookup and the first
tone's stall into ``s_tready``, which has no register between the ports (see
the synthesis notes and the README's known issues). The equivalence checker
proves both routed buffers equal to their RTL (``make eq-vec-us_buffer`` and
``make eq-vec-ds_buffer``).

Checker
-------

``dv/chk/gmb_vec_buffer_chk.sv`` is bound to every instance. It checks that no
transfer is taken in reset, that the input and the offered symbol hold while
stalled, that slots and areas never pass their bounds and no tone is stored
without room, and that symbols leave once each, in arrival order, decided and
stored, with the TID, TUSER and tone count (cut to 4,096) that they came in
with. It also checks that reads come only while a symbol is handed and never
touch a freed slot, that a symbol gets exactly ``tones`` reads with the last
one marked unless a flush command allows an early last read, that the matrix
takes a symbol no earlier than the last read of the previous one, that a head
that may leave is offered within 40 cycles, and that a flush drops only when
nothing is being sent and within 2 cycles of that. ``mat_buf_flush_drop`` may
be nonzero only in the cycle after a command and may not exceed the symbols
handed since the command before, and the pending ``flush_drop`` count must
never wrap. The set table may take at most one closure from the input in a cycle
(a join, a stall closure or a stale closure), and the head's set must never
be the one that opens in that cycle, because the closure cases and the head
read rely on both. Every set id that reads the table must name one of its 20
entries. This is checked for the arriving symbol's id, the head's id while the
order holds a symbol, and the id read at a hand-off. The write queue and the
slot FIFOs carry the FIFO checker.

Unit testbench
--------------

``dv/unit/vec_buffer`` runs the upstream and the downstream parameters side by
side. Each harness drives random symbols with random gaps, plays the matrix
with random ready and read spacing, and checks every hand-off field, every
read word, ``s_tready`` against the storage rules, the flush handshake and
the event counts against a reference written from the interface specification
and this document. The matrix model gives every symbol it takes a cycle in
which its first tone is shown, in take order, 2 to 20 cycles after the take
unless a phase says otherwise. It takes no new symbol while 12 are unshown.
At a flush command it counts the unshown symbols, drives that count on
``mat_buf_flush_drop`` and adds it to the expected ``FLUSH_DROP``, and ends
the symbol it reads with an early last read if that symbol is among them.
The proof checker is bound as well, so the offer property runs here too. It tracks the slots, areas and set entries with the
release timing given in `Timing`_, so it predicts stall closures exactly.

.. list-table::
   :header-rows: 1

   * - Phase
     - Traffic
   * - in step
     - four vectored lines, complete sets at N = 512
   * - mixed
     - three vectored lines out of step by two sets, time-out, missing,
       wrong-size, duplicate, reference and late symbols, a plain line with
       random lengths
   * - queue full
     - a member waits while short plain symbols fill the slots
   * - set table full
     - one line runs five sets ahead of the other, so four sets are open
   * - closed sets
     - fourteen complete sets of one member each and a few short plain
       symbols wait behind a matrix that is ready 2% of the time
   * - one line
     - only one of four vectored lines sends, twelve sets
   * - area full
     - one line sends three symbols at N = 8,192 before the other starts
   * - cut
     - symbols of 4,100 tones on a plain and a vectored line
   * - configuration
     - ``VEC_MASK`` and the rest of the configuration change while sets are
       open
   * - flush
     - four flushes in mid-traffic, each with a second command during it
   * - flush at last read
     - a command in the cycle of a member's last read while the next member is
       offered and the matrix is ready
   * - flush after head due
     - a command 0 to 7 cycles after the last tone of a plain symbol and of a
       two-member set, which includes the cycle after the head becomes due,
       when its offer is registered and withdrawn at once
   * - early last
     - shows 600 to 800 cycles after the take, and a command while the matrix
       reads a plain symbol, a member and a set's last member, twice each
   * - second drop at the discarded TLAST
     - a flush in mid-arrival of a 600-tone symbol, then a second command 0 to
       3 beats before its TLAST, so one drop meets that beat
   * - rate
     - four lines at N = 8,192, one tone every two cycles in, one read every
       two cycles
   * - stale sets
     - wrong-size symbols open every set entry with the time-out off
   * - reset
     - reset in mid-traffic, then traffic from the first cycle after it

``make unit-vec_buffer`` runs the testbench in the simulator and in Verilator
with seed 1. ``+SEED=n`` moves both harnesses to other random streams. With
the eight-entry table and no low offer in the flush command cycle, the closed
sets phase and the flush at last read phase both fail. With the offer
property that exempts only a busy flush, the flush after head due phase fails
``a_buffer_head_offered`` in both harnesses, and without the end of the
discard at a second drop, the second drop phase stalls on the lost symbol.
The last runs gave:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - simulator, seed 1
     - pass, 6,326,876 checks
   * - Verilator, seed 1
     - pass, 6,254,306 checks
   * - symbols handed, per harness (simulator)
     - 422 upstream, 410 downstream
   * - stall closures, per harness (simulator)
     - 12 and 11, and 3 each for four open sets
   * - heads withdrawn by a flush, per harness (simulator)
     - 9 and 11
   * - commands in the cycle after a head became due (simulator)
     - 1 plain and 2 member heads in each harness
   * - reads ended early, per harness (simulator)
     - 13 and 14, among them 2 of a set's last member in each
   * - rate phase
     - 49,152 tones taken in 98,315 and 98,313 cycles
