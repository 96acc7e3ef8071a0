Coefficient stores
==================

Each direction has one coefficient store (``gmb_vec_coef``). It holds the
off-diagonal coefficients of every line and tone in a one-port SRAM with one
96-bit word per row, so the matrix reads a whole row in one access. The
upstream instance (``UPSTREAM`` = 1) also holds the direct-path estimates D
and their reciprocals R. Downstream the direct-path ports are tied off at the
top and the store refuses every direct-path request.

The matrix reads with priority and gets its data exactly two cycles later.
Every change of a row is a read-modify-write of the whole row, because the
macros have no write mask. The changes come from three sources: the APB
window, the update unit and the clear engine. They run in the cycles the
matrix leaves free, several rows at a time, and a short list of the rows in
flight keeps changes that meet on one row in the order they were accepted.

The unit is split into six files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contains
   * - ``gmb_vec_coef``
     - the acceptance enable after reset, the three parts below and the downstream tie-offs
   * - ``gmb_vec_coef_store``
     - coefficient RAM, acceptance, RAM port schedule, row change, window answers
   * - ``gmb_vec_coef_pend``
     - the pending list, shared by both stores
   * - ``gmb_vec_coef_clear``
     - the clear engine of the direction
   * - ``gmb_vec_diag``
     - direct-path RAM with the same acceptance and pending list, new D, answers
   * - ``gmb_vec_recip``
     - the pipelined reciprocal

Ports
-----

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Use
   * - ``mat_coef_rd_valid``, ``mat_coef_rd_row``, ``coef_mat_rd_data``
     - in, in, out
     - row reads by the matrix, data in the second cycle after the request only
   * - ``upd_coef_req_*``, ``coef_upd_req_ready``
     - in, out
     - changes from the update unit (SUB), no answer
   * - ``ctl_coef_req_*``, ``coef_ctl_req_ready``, ``coef_ctl_rsp_*``
     - in, out
     - window READ and WRITE, one answer each, in order
   * - ``ctl_coef_clear_valid``, ``ctl_coef_clear``
     - in
     - clear command (all, or a line mask), a one-cycle pulse
   * - ``coef_ctl_clear_busy``, ``coef_ctl_clear_done``
     - out
     - busy lines of the running clear, and a pulse at its end
   * - ``mat_diag_rd_*``, ``diag_mat_rd_data``
     - in, out
     - direct-path reads by the matrix, as the row reads
   * - ``upd_diag_req_*``, ``diag_upd_*``
     - in, out
     - READ and ADD from the update unit, one answer each, in order
   * - ``ctl_diag_req_*``, ``diag_ctl_*``
     - in, out
     - window READ and WRITE, one answer each, in order

Row layout
----------

Row {tone, i} holds the three terms of line i at that tone. Term t is the
coefficient of line t for t < i and of line t + 1 otherwise, at bits
[32t+31:32t], with the real part in the low 16 bits. For example row 6 is tone
1, line 2, and its term 2 at bits [95:64] is M_23(1).

A direct-path row is ``gmb_vec_diag_row_t``: D as two 32-bit parts, then the
valid bit, the exponent and the two 16-bit parts of R, 103 bits in all.

Operation
---------

Acceptance
~~~~~~~~~~

In each cycle the store takes at most one request: the window's if it can,
else the update unit's, else the clear engine's. A request can be taken when
the pending list has a free slot and holds no entry on the request's row. A
waiting window request holds the update unit and the clears back, even when
the window itself is blocked by its row. Nothing new then queues ahead of it,
which keeps the window access within its bound. A blocked update request does
not hold the clears back. Ready is high only in the cycle a request is taken.

The pending list has four slots in the coefficient store and nine in the
direct-path store. A slot is taken at acceptance and passes three pointers in
order: the read pointer issues the row read, the ready pointer marks the new
row as ready, and the head retires the slot with its write. A READ retires
without a write. Every request is therefore read, changed, written and
answered in acceptance order, and a second request on a row waits until the
first one's write has landed.

RAM port
~~~~~~~~

The matrix request is registered before it reaches the RAM, which keeps the
port off the macro pins. In each cycle the RAM then does one of these, in
this order of priority:

#. the matrix's read, in the cycle after its request;
#. the write of the head slot, once its new row is ready;
#. the read of the slot at the read pointer.

The matrix's data leaves straight from the RAM's read port in the next cycle,
two cycles after the request. It is valid in that cycle only, because the
next change may read the RAM in the same cycle. The matrix registers it.

Because the head write goes before new reads, rows leave the list as soon as
they can, and with the matrix reading every other cycle the free cycles
alternate between reads and writes.

Coefficient pipeline
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - A
     - request taken, slot filled with the request
   * - A + 1 or later (R)
     - RAM read of the row
   * - R + 1
     - read data and the slot's request registered
   * - R + 2
     - new row formed and stored in the slot, slot ready
   * - R + 3 or later (W)
     - RAM write of the new row, slot retired, window answer with the row as
       written (WRITE) or as read (READ, which has no write)

The answer leaves in the cycle the slot retires. We keep a copy of the head
slot's operation, source and row in flops, and the pending list keeps the
head's valid flag in a flop too. They are loaded one cycle ahead, from the
head slot or, when the head retires, from the next one, and a row written in
that cycle is taken as written. One more flop says that the head is valid
and owes the window an answer. The window's answer valid is that flop and
the RAM schedule (a READ, or a free RAM cycle for the write), so it does not
pass through the RAM's write select, whose fan-out is large before the
layout buffers it. No decode of the head pointer lies in front of the
control unit's register read mux. The same copies give the RAM its write
data. The coefficient store needs no copy of the source beside that flop.

The change is one 18-bit subtraction with a 16-bit clamp per part (SUB), the
low 16 bits of each part (WRITE) or zero (CLEAR), for each term in
``term_en``. Other terms keep their value.

Direct-path pipeline
~~~~~~~~~~~~~~~~~~~~

The read data goes straight into the new D, which is one 35-bit add and a
clamp after the RAM's read mux (ADD), the low 32 bits of the request (WRITE)
or zero (CLEAR). D is registered and enters the reciprocal. The slot takes the
new D with the old R at once, and R when the reciprocal answers, 14 cycles
later. The row is written and answered in the cycle after. A READ rides the
reciprocal as well, so rows become ready in read order and one ready pointer
serves all of them. Its answer is the row as stored.

Reciprocal
----------

``gmb_vec_recip`` takes one operand a cycle and answers exactly 14 cycles
later with the tag it was given. It follows the Reciprocal section of the
interface specification step by step:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - bit length n of the OR of both magnitudes, which equals that of the larger one
   * - 2
     - shift of both parts by s = n - 15 to 16-bit an, bn
   * - 3
     - an^2 and bn^2, one 16 x 16 square each, and the magnitudes and signs of an and bn
   * - 4
     - q = an^2 + bn^2
   * - 5
     - dividends ``2|an| 2^28 + q`` and ``2|bn| 2^28 + q``, divisors 2q and 6q
   * - 6 to 13
     - restoring division, two quotient bits a stage
   * - 14
     - signs, exponent n + 13, and the zero case

The quotient ``floor((2|u| + q) / 2q)`` is at most 2^14, so 16 quotient bits
are enough and the dividend without its low 16 bits is already below the
divisor. Each division stage compares the shifted remainder with the divisor,
twice the divisor and three times the divisor in parallel and keeps the
largest that fits. That is one 35-bit subtraction and a four-way select a
stage. For example D = (1, 0) gives n = 1, s = -14, an = 16,384, q = 2^28,
R_re = 16,384 and R_exp = 14, which is exactly 1. With D = 0 the row holds R
invalid with every field zero.

Clears
------

The clear engine walks the rows 0 to 16,383 in address order, which is tone
by tone with the four row lines of a tone together. At row {tone, i} it asks
the coefficient store to clear every term when the command is a whole clear
or i is in the line mask, and otherwise the terms whose column is in the
mask. A row with no such term is skipped in one cycle. Upstream it also asks
the direct-path store to clear D at the rows of the lines in the mask, or at
every row. A row moves on once both stores have taken what it asked of them.

After the last row the engine waits until neither store holds one of its
changes, and then raises ``coef_ctl_clear_done`` for one cycle, in the first
cycle in which ``coef_ctl_clear_busy`` is clear. Busy holds every line of the
mask, or all four for a whole clear, from the cycle after the command until
then. Updates and window requests keep flowing during a clear and meet its
changes in acceptance order like any other request.

Hazards
-------

The cases below are where requests meet. Each is handled by the acceptance
and the pending list, without any other bypass.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - window write, update and clear on one row, in the cycles around an
       earlier change's read and write
     - each waits for the write before it, so all take effect in acceptance order
   * - two reports, or a READ and an ADD, on one row
     - the second waits, so an update never reads a value that is about to change
   * - matrix read of a row that is in the list
     - it gets the row before or after the whole change, never a part
   * - matrix read in the cycle a write was due
     - the write waits one cycle, the matrix never waits
   * - window request while the list is full of updates
     - updates and clears stop until the window request is taken
   * - reset in mid-change
     - the list, the clear engine and every answer are dropped, and a row
       whose write had not landed keeps its old value

Latency and rate
----------------

Measured in the unit testbench, from the cycle a request is taken to its
answer. With the matrix reading, the figure depends on where its reads fall,
because each one delays the next read or write of the change by a cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - coefficient READ or WRITE, idle store
     - 4
   * - coefficient READ or WRITE, matrix reading
     - 4 to 6
   * - direct-path READ or WRITE, idle store
     - 18
   * - direct-path READ or WRITE, matrix reading
     - 18 to 20
   * - longest window access, from valid to answer, coefficient store
     - 22
   * - longest window access, from valid to answer, direct-path store, with
       every request on the row the saturating update stream sent last
     - 54
   * - whole clear with random matrix reads and no other traffic
     - about 60,000

With the matrix reading every other cycle and the update port always valid,
both stores take 500 changes in 2,000 cycles, one every four cycles, which is
all that two RAM accesses a change allow. With the matrix idle the
coefficient store takes one change every two cycles (1,000 in 2,000 cycles)
and the direct-path store 693, where its nine slots and the reciprocal's
latency set the pace.

Synthesis of the upstream instance alone at the slow corner, before the head
copies, met the 2,573 ps clock with 111 ps to spare by the layout estimate,
with about 21,600 cells, 4,600 of them flops, beside the two RAMs. The latest
path was a stage of the reciprocal's divider. In the whole-block synthesis
(``make synth-vec``) the upstream instance now has 22,095 cells, 4,841 of
them flops. Its latest paths run from the RAM's read mux through the new D
into the slots, and the window answer leaves from flops.

In the worst case a window request waits for the entries already in the
direct-path list to drain, because it holds every other source back, and
then makes its own trip. Its access is therefore bounded by the list depth
and the reciprocal latency. Nine slots are the fewest that keep the rate at
one change every four cycles (eight give 469 changes in 2,000 cycles), and
they leave the window access about ten cycles inside the 64 cycles that the
specification allows, counted from the APB setup phase.

Additions to the interface specification
----------------------------------------

These behaviours are not fixed by the specification and are the unit's own:

* A READ is answered when it leaves the pending list, in order with the
  changes around it, not in the cycle its row is read.
* The answer of a WRITE or ADD carries the whole row as written, R included.
* A waiting window request holds the update unit and the clears back, so a
  window access is bounded whatever the update unit sends.
* The priority is strict, so a clear advances only in cycles the update unit
  leaves free. An upstream walk that keeps the update port busy delays a
  clear until the walk ends, and the clear then finishes on its own.
* No request is taken in the first cycle after reset, because the acceptance
  enable is a flop that is set by the first clock edge out of reset.
* A clear with an empty mask walks every row, changes nothing and ends with
  ``coef_ctl_clear_done``.
* A reset ends a running clear without ``coef_ctl_clear_done``. Rows it had
  reached are clear, the others are not.
* ``coef_mat_rd_data`` and ``diag_mat_rd_data`` are valid only in the second
  cycle after the request, and change when the store reads the RAM again.
* The downstream instance never raises a direct-path ready or answer, and its
  direct-path read data is zero.

Verification
------------

The unit testbench (``dv/unit/vec_coef``) runs one store of each direction
and the reciprocal alone. A reference store in the testbench applies every
request at its acceptance with the arithmetic of the specification, including
its own reciprocal, and checks every answer, every matrix read of a test row
(it must be a state of the row no older than the one last seen) and every
read of another row (it must be zero after the first clear). The clear
acceptances are watched only to learn where each clear falls among the other
requests on its row, and the walk order and terms are checked against the
command.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it covers
   * - whole clear from unknown RAM
     - clear walk, busy and done, every row zero afterwards
   * - window latencies, idle and with the matrix
     - the figures above
   * - random meetings on 20 rows at tones 0, 1, 2, 2,048 and 4,095
     - window, update and matrix traffic on few rows, with line clears,
       mixed masks and a whole clear walking through them. Requests pick the
       rows just ahead of a running clear more often, and the run fails
       unless every source was taken within a few cycles of another request
       on the same row
   * - rate
     - one change every four cycles in each store, with the matrix reading
       every other cycle
   * - window against a saturating update stream
     - each window request on the row the stream sent last, within 64 cycles
   * - reset in mid-traffic and mid-clear
     - nothing taken in reset or in its first cycle after, traffic and a new
       clear afterwards
   * - reciprocal
     - 20,000 operands, random and edge values (0, one part 0, -2^31,
       2^31 - 1, +-1, powers of two), against the formula, with its latency

Both the simulator and Verilator pass it (``make unit-vec_coef``), with the
bound checker ``dv/chk/gmb_vec_coef_chk.sv`` in place. The checker asserts
these rules in both stores:

* a waiting request holds its value until it is taken;
* at most one request is taken a cycle, and none in reset;
* a matrix read reaches the RAM in the next cycle, whatever else waits;
* no two pending entries share a row;
* entries retire in acceptance order, and every window and update request is
  answered once, as it retires;
* the head's valid flag, the copies of its operation, source and row, and the
  flag of a window answer match the head slot;
* the reciprocal answers exactly 14 cycles after its operand;
* clear busy shows the command's lines until done, and done comes only after
  both stores hold none of the clear's changes.
