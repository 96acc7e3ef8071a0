Update unit
===========

The update unit (``gmb_vec_update``) adapts the coefficients of both
directions in the background. One instance serves both. Downstream it takes
the CPEs' report samples on ``s_err`` and turns each applied sample into SUB
requests on the precoder rows of its tones. Upstream it owns the sync error
RAM, which the matrix fills during a complete sync set, and after every such
set it walks the set's tones and sends SUB requests to the canceller rows and
ADD requests to the direct-path estimates. The two directions have their own
store ports and run at the same time.

The arithmetic is the one of the Adaptation section of the Gambrel-VX
interface specification. This page explains how the unit gets there and what
it decides where the specification is silent.

The unit is split into four files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contains
   * - ``gmb_vec_update``
     - the two halves and the event and busy outputs
   * - ``gmb_vec_update_ds``
     - report queue, judge, pattern reads, delta stages, request register
   * - ``gmb_vec_update_us``
     - sync error RAM, walk control, fetch, loader, row queues, request registers
   * - ``gmb_vec_update_us_arith``
     - the six-stage delta arithmetic of the upstream walk

Ports
-----

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Use
   * - ``s_err_*``
     - in
     - report samples, AXI4-Stream, TLAST is not used
   * - ``upd_sync_rd_count``, ``sync_upd_entry``
     - out, in
     - downstream sync table, entry one cycle after the count
   * - ``ds_upd_sync_ref``
     - in
     - the downstream ``SYNC_COUNT`` that ages are measured from
   * - ``ctl_upd_*_live``, ``ctl_upd_*_pilot``
     - in
     - ``PILOT_LOG2``, ``SYNC_SCALE``, ``ERR_AGE`` and the pilot sequences
   * - ``upd_*_pat_rd_*``, ``*_upd_pat_rsp_*``
     - out, in
     - pattern byte reads, responses in request order
   * - ``mat_upd_err_*``
     - in
     - sync error writes by the matrix, at most one every two cycles
   * - ``mat_upd_done_valid``, ``mat_upd_done``
     - in
     - an upstream sync set has finished
   * - ``upd_mat_busy``, ``upd_ctl_busy``
     - out
     - an upstream walk is running, or a complete sync set is writing its
       errors (the same signal)
   * - ``upd_us_coef_req_*``, ``upd_ds_coef_req_*``
     - out, in
     - SUB requests to the coefficient stores
   * - ``upd_diag_req_*``, ``diag_upd_rsp_*``
     - out, in
     - READ and ADD requests to the direct-path store, every request answered in order
   * - ``upd_ctl_events``
     - out
     - one-cycle outcome pulses per line, ``sync_skip`` and ``sync_done``

Downstream reports
------------------

A sample enters a 64-entry queue (``gmb_fifo``). ``s_err_tready`` is the queue's
free state, gated low in reset. A sample offered through a reset is taken at
the first clock edge after the release.

The queue head goes to the judge stage. In the cycle it leaves the queue its
count drives ``upd_sync_rd_count``, and in the judge stage ``sync_upd_entry``
holds the table entry of that count. If the judge stage has to wait, the count
of the waiting sample stays on the read port, and the entry remains the
sample's own. The judge takes the drop rules in the specification's order
(age or unknown count, adapt mask, incomplete set, band) and registers one
outcome pulse for the sample's line. A sample waits in the judge stage only
when the job queue or the two-entry pattern request queue is full. The
request queue is there so that the judge never waits on the pattern port's
ready in the same cycle, which would put that port's ready in the path to the
sync table's read address.

An applied sample becomes a job. In the same cycle the unit queues the pattern
read of its tone k. The job carries the error, the pilot bits p_j(t mod T) of
all four lines (from ``ctl_upd_ds_pilot`` and ``PILOT_LOG2``), the set's
vectored mask, the shift ``s = SYNC_SCALE + 1 + STEP[i] - 14`` and the last
tone of its block, ``min(k + 2^DECIM - 1, BAND_HI)``. The job queue and the
pattern response queue are both eight deep. A response always belongs to a
queued job, which keeps the response queue from filling.

Two stages then form the deltas of the three terms of row i. The gain stage
forms g from the error and the unit point of each column j (a sign flip per
part, no multiplier) as an 18-bit number. The delta stage rounds and shifts g
by s, or shifts it left by -s, and clamps the result to the 18 bits of
``gmb_vec_delta_t``. The clamp never changes the stored coefficient, because
a coefficient lies in -2^15 to 2^15 - 1, so any delta past 2^17 - 1 in either
direction saturates ``sat16(P - delta)`` just as the unclamped value would.
The delta stage rounds a right shift as ``((g >>> (s-1)) + 1) >>> 1``, which
equals ``(g + 2^(s-1)) >>> s``, so the shift comes ahead of a short increment
on 19 bits. The gain stage hands it the direction and the amount (-s to the
left, s - 1 to the right), so no decode of s is left in the delta stage. For
example, with g = 5 and s = 1 we get ``((5 >>> 0) + 1) >>> 1 = 3``, which is
``(5 + 1) >>> 1``.

The request register then issues one SUB per row (i, k') for every k' from k
to the block's last tone, with ``term_en`` set on the terms of vectored
columns. The register loads the next sample's row in the cycle that the last
row of the current one is taken, and back-to-back samples leave no gap.

Upstream walk
-------------

The sync error RAM holds 16,384 words of 64 bits (real part low), addressed by
the row ``{tone, line}``. The matrix writes it at most every other cycle, and a
write always wins the port. The walk reads in the other cycles.

``mat_upd_done_valid`` starts a walk when the set is complete, was not skipped
and no walk runs. The walk keeps ``upd_mat_busy`` high until every request of
the walk has been taken by its store, when ``sync_done`` pulses for one cycle
and busy falls. A skipped set pulses ``sync_skip``. An incomplete set makes no
walk.

Busy also rises with the first error write of a sync set and stays high until
that set's done arrives. The members of two sets can leave interleaved (for
example A1, A2, B1, A3, A4), and without this window the matrix would not skip
sync set B, whose errors would then overwrite those of set A before A's walk
reads them. A skipped set's done inside the window leaves busy high. Only a
complete sync set that was not skipped writes errors, so only such a set opens
the window. An incomplete set writes none and, unless it was skipped, sends no
done. The closing done that the matrix sends for a sync set cut short by a
flush is incomplete, and it ends the window without a walk.

The walk captures the set's configuration and count. In the next cycle it
takes the pilot bits of count t (with ``PILOT_LOG2`` as it stands then) and
the last base tone, ``min(BAND_HI, N/2 - 1)``. The base tones are
``BAND_LO + m 2^DECIM`` up to that tone.

Every base tone goes through four steps, each of which can work on a
different tone:

#. Fetch. For every vectored line in increasing order, one RAM read of
   e_i(k) and one READ of the direct-path row (i, k), and one pattern read of
   k. The fetch runs ahead of use by up to eight lines of errors and
   reciprocals and two pattern bytes.
#. Load. The loader takes one line a cycle from the error and reciprocal
   queues, and the pattern byte with the last line, into a staging record.
#. Work. The staging record moves to the work record when the previous tone
   has issued its last step and both row queues have room for one row per
   vectored line. The work record issues one line pair a cycle to the
   arithmetic: for each vectored row i the three terms, then the diagonal. A
   row that does not adapt takes only its diagonal step.
#. Issue. Each finished row is queued twice, as a canceller row (three term
   deltas and ``term_en``) and as a direct-path ADD. Two request registers walk
   the rows k' of the block, up to ``BAND_HI``.

The arithmetic is a fixed pipeline behind one operand register:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - operand
     - line select, reciprocal of column j, shift ``R_j_exp - 13 + STEP[i]``
   * - 1
     - 34-bit gain g = e_i conj(x_j) by sign flips and one add per part
   * - 2
     - eight products of the gain halves with R_re and R_im, and g + 2^DSTEP
   * - 3
     - complex sums of each half, and the diagonal shift by DSTEP + 1
   * - 4
     - high and low halves joined into v, and the rounding half 2^(s-1) decoded
   * - 5
     - v + 2^(s-1)
   * - 6
     - shift by s and clamp to 18 bits

The 34-bit gain is split into a 17-bit unsigned low half and a 17-bit signed
high half, so each product is one 18 x 16 multiply with a stage of its own. A
term is enabled when row i adapts, column j is vectored and R_j(k) is valid.
The shift s is at least 1 for every valid R. The clamp to 18 bits does not
change the coefficient, for the same reason as downstream.

The direct-path port carries both the fetch READs and the ADDs, through one
request register. READs go first when both wait. The store answers every
request, ADDs included. A small tag queue records for each request taken
whether it was a READ, and only READ answers go to the reciprocal queue.

Hazards
-------

The deltas of tone k must use R_j(k) as it stood before tone k's ADDs. The
ADDs of a tone can only be formed after its READ answers have arrived. Its
READs are therefore always taken by the store first, and the store keeps the order in
which it takes requests on one row. Rows of different base tones never meet,
because the rows of tone k end before the next base tone.

Downstream, the samples of one report are applied in arrival order because
the queue, the jobs and the request register keep their order and the store
applies changes in the order it takes them.

The sync error RAM holds the errors of one set at a time. The matrix writes
only the errors of a complete sync set that it did not skip, and it skips every set whose
first member leaves while ``upd_mat_busy`` is high, which the error window
above extends back to the first error write. A set that still finishes
complete while a walk runs would need errors that the RAM no longer holds. The
unit counts it as skipped (``sync_skip``) and makes no update.

Latency and rate
----------------

Measured in the unit testbench with stores that never refuse a request and
answer one cycle after taking it:

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - report sample taken to its first SUB request
     - 9
   * - 64 back-to-back samples at DECIM 0, last request taken
     - 73
   * - walk of 256 tones, four lines vectored and adapting, DECIM 0
     - 4,117 (16 a tone, four work steps per adapting line)
   * - walk of 64 tones, four lines adapting, DECIM 2
     - 1,288 (20 a tone, the direct-path port's 20 requests)
   * - walk of 256 tones, four lines vectored, none adapting, DECIM 0
     - 2,186 (8.5 a tone, the direct-path port's 8 requests)

A walk is counted from the cycle after ``mat_upd_done_valid`` to the fall of
``upd_mat_busy``.

Synthesis of the unit alone at the slow corner meets the 2,573 ps clock with
about 39,000 cells, 10,600 of them flops (most in the report queue). The
latest path is a gain-by-reciprocal product of arithmetic stage 2.

Downstream the unit takes one sample a cycle and issues one request a cycle.
Upstream a tone takes the largest of its work cycles (four per adapting line
and one per other vectored line), one direct-path request per READ and ADD,
and one canceller request per row. Against a store that takes one change
every four cycles the direct-path port sets the pace: 4 (1 + 2^DECIM) cycles per vectored line and base tone. A full
walk at N = 8,192, four lines and DECIM 0 then takes about 4,096 x 32 =
131,072 cycles (0.34 ms), far less than a sync period.

Additions to the interface specification
----------------------------------------

These behaviours are not fixed by the specification and are the unit's own:

* Upstream base tones stop at N/2 - 1 of the set, because the matrix forms
  errors only for tones of the symbol. The rows k' of a block still run to
  ``BAND_HI``.
* Upstream canceller rows are updated only for lines that are both adapting
  and vectored, since only vectored lines have errors in the RAM.
* A complete upstream set that finishes while a walk runs is counted in
  ``US_SYNC_SKIP`` and makes no update.
* ``UPDATE_BUSY`` (``upd_ctl_busy``) is the same signal as ``upd_mat_busy``.
  It rises with the first error write of a complete upstream sync set that
  was not skipped, a few cycles after its first member starts to leave, and
  not at the leaving itself. It falls when that set's walk ends, or at the
  closing done of a set that a flush cut short. An incomplete or skipped sync
  set never raises it.
* A row with no term to change (no other vectored column, or no valid
  reciprocal) takes no request.
* ``PILOT_LOG2`` and ``SYNC_SCALE`` are read when a sample is judged or a
  walk starts. The downstream sync table and ``SYNC_COUNT`` are read when the
  sample is judged.
* ``s_err_tlast`` is ignored. Samples are judged one by one.

Verification
------------

The bound checker ``gmb_vec_update_chk`` holds the handshake rules (every
request held while refused, nothing offered in reset), one outcome pulse per
taken sample counted against the samples, the queue bound, responses only for
requests taken, busy over every upstream request and ``sync_done`` at its
end, the matrix's write spacing, and no push into a full internal queue.

The unit testbench (``dv/unit/vec_update``) models both coefficient stores,
the direct-path store with the reciprocal of the specification, both pattern
stores with random answer delays, and the sync table. Its reference judges
each sample and applies the specification's formulas with unclamped deltas to
copies of the stores. After each phase every word of the three stores is
compared with its copy. The phases are reports of every outcome against a
slow and a fast store, decimation at band edges, walks with valid and invalid
reciprocals and with a band past N/2, skipped and incomplete sets, a set
finishing during a walk, a walk with no base tone below N/2, reports beside a
walk, and a reset in mid-traffic with a sample offered through it, followed by
more reports and a walk. It passes in the simulator and in
Verilator (``make unit-vec_update``).
