Correlator
==========

The correlator (``gmb_cor``) gathers the statistics that the eigen-solver
needs to train a line's TEQ. It taps the tagged samples on their way from the
timing stage to the TEQ and, for every line with a job, sums three sets of
correlations into the line's words of the correlation memory:

* ryy(m), the autocorrelation of the received samples y, for m = 0 .. L-1,
* c(m), the cross-correlation of y with the line's reference symbol x, for
  m = 0 .. M-1 with M = L + Nb + D - 2,
* rxx(m), the autocorrelation of the reference symbol, for m = 0 .. Nb-1.

L is the tap count, Nb the window length, D the number of candidate delays.
Training runs with CE = 0 on a periodic training signal, so the reference
sample that belongs to a received sample is found from the position in the
sample's tag. The correlator never slows the samples down.

The unit is split into four modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``gmb_cor_seq``
     - beat serializer, job state per line, reference reads
   * - ``gmb_cor_issue``
     - record queue, feed history per line, lane operands
   * - ``gmb_cor_lanes``
     - products, rounding shift, 40 accumulators per line
   * - ``gmb_cor_mem``
     - correlation memory, solver and table ports, clear and write-back

Passes
------

A job is done in passes. Each pass covers up to 40 lags of one kind and sums
over whole training periods. The passes of a job run in this order:

.. list-table::
   :header-rows: 1

   * - Pass
     - Lags
     - Periods
   * - ryy
     - 0 .. L-1
     - 2^K
   * - c, group g = 0 .. ceil(M/40) - 1
     - 40g .. min(40g + 39, M - 1)
     - 2^K
   * - rxx, group g = 0 .. ceil(Nb/40) - 1
     - 40g .. min(40g + 39, Nb - 1)
     - 1

Every pass is preceded by one setup period, during which the line's feed
history fills with the samples the pass needs and the previous pass is added
into memory. At L = 32, Nb = 128, D = 32 and K = 4, a job is 1 + 5 + 4 = 10
passes and takes 16 + 80 + 4 + 10 = 110 periods after the first period start,
which is about 26 ms at N = 16,384.

Period rules
~~~~~~~~~~~~

The job state of a line is updated at each of its samples, in the order the
samples reach the correlator. The state is one of idle, setup, run and finish.
A sample with ``period_start`` set opens a period, and that period is clean
when all of these hold:

* the line's previous sample had ``last_kept`` set,
* the tag has none of ``ev_slip``, ``ev_stuff``, ``ev_offset`` and
  ``ev_frame``.

``ev_stuff_refused`` and ``ev_bank`` do not make a period unclean, because the
samples before the TEQ do not move. The first rule catches a line that was
disabled and enabled again.

At a sample with ``period_start``:

.. list-table::
   :header-rows: 1

   * - State
     - Condition
     - Outcome
   * - setup
     - the previous period was a clean setup period, and this one is clean
     - the pass starts with this sample (run, period count 0)
   * - setup
     - otherwise
     - stay in setup; this period is a setup period if it is clean
   * - run
     - 2^K periods done (1 for rxx)
     - the pass ends before this sample and is added into memory; the next
       pass goes to setup, and this period is its setup period if it is clean
   * - run
     - fewer periods done, this period not clean
     - the pass restarts: back to setup, and this period is not a setup period
   * - run
     - fewer periods done, this period clean
     - the period count goes up by one

After the last rxx pass the line waits in finish until that pass is in memory,
then goes idle and raises ``cor_ctl_done``. A restarted pass throws its sums
away. It starts again from its first period, after a fresh clean setup period,
so a restart costs two periods or more.

For example, with K = 2 and a slip that takes effect in the third period of
the ryy pass, that period is not clean. The pass restarts, the following
period is its setup period, and ryy runs the four periods after it.

Feed history
~~~~~~~~~~~~

Each line keeps the feed values f of its last 127 samples processed in setup or
run. The feed of a sample is y for the ryy and c passes and their setup
periods, and x(pos mod N) for the rxx passes and their setup periods. Because
a setup period is at least 512 samples long and feeds the pass's own kind,
every history value that a pass reads was fed by that kind.

Arithmetic
----------

For a sample n of a pass, y(n) is its 16-bit value, pos(n) its tag position,
N = 2^log2n from its tag, and x(i) the i-th 16-bit sample of the line's
reference window (word i/2 of the ``ref`` table, the lower half for even i).
f(n - p) is the feed of the p-th sample before n in the history, and f(n) is
its own feed. Each pass has 40 accumulators a(j), j = 0 .. 39, and adds one
term t(j) to each at every sample:

.. list-table::
   :header-rows: 1

   * - Pass
     - t(j)
     - a(j) goes to
   * - ryy
     - rs(y(n) f(n - j))
     - ryy(j)
   * - c, group g
     - rs(x((pos(n) - T) mod N) f(n - j)) with T = delay0 - L + 40(g + 1)
     - c(40g + 39 - j)
   * - rxx, group g
     - rs(f(n) f(n - 40g - j))
     - rxx(40g + j)

with f(n - 0) = f(n). Terms whose target lag lies outside the job's range are
zero and are never written. The modulo is taken on the two's complement
difference, so T may be larger than the position or negative.

In the c pass, accumulator j pairs the reference sample of sample n with the
received sample j places earlier, which is the lag tau = T - j of
c(m) = sum y(n) x(n - tau) with tau = delay0 - L + 1 + m, as the solver
expects. A c sum therefore includes up to 39 received samples of the setup
period and leaves out the last ones of the pass. Over a periodic training
signal the two are the same statistic.

The product is the exact 32-bit product of two signed 16-bit values. The
shift s = ``COR_CFG1.SHIFT`` (0 to 15) rounds half up:

  rs(v) = (v + 2^(s-1)) >> s for s > 0, rs(v) = v for s = 0,

with an arithmetic shift. At the first sample of a pass, a(j) = t(j). At every
later sample of the pass, a(j) = sat48(a(j) + t(j)) in sample order, where
sat48 clamps to [-2^47, 2^47 - 1]. At the end of the pass, each word in range
becomes w = sat48(w + a(j)).

A start clears the line's 350 words to zero before the first pass ends, so
every word holds the sum of its single pass. Any clamp, in an accumulator or in
the memory update, sets the line's SATURATED flag, which stays set until the
next start. A saturated job still runs to its end. Software, or the training
sequencer, must treat it as failed.

The sums stay exact while 2^K x N x 2^(30-s) <= 2^47, for example with s = 1
at N = 16,384 and K = 4 for a full-scale training signal. Real signals have
far more room.

Memory layout
~~~~~~~~~~~~~

Each line has 350 words of 48 bits, laid out as the solver reads them:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0 .. 31
     - ryy(0) .. ryy(31)
   * - 32 .. 159
     - rxx(0) .. rxx(127)
   * - 160 .. 349
     - c(0) .. c(189)

Words past a job's range keep zero after its start.

Control and the hold
--------------------

Sampling-clock slips and stuffs in the middle of a pass would smear the
statistics, so a line's timing must stay still while it correlates.

* A job starts only on ``COR_CMD.START``, written by firmware or later by the
  training sequencer. Firmware must not start a job before the line's
  sampling clock is locked.
* ``cor_ctl_busy`` is high from the start to the done pulse. Control uses it
  as the hold and refuses ``CMD.SLIP``, ``CMD.STUFF``, ``OFFSET`` and
  ``FRAME`` writes for the line with PSLVERR while it is high. The pilot
  tracker must use the same hold for its own requests.
* A slip, stuff, offset or frame change that still takes effect during a pass
  (one that was pending at the start, for example) shows in the tags and
  restarts the pass, as above.

A new start while a job runs restarts the job from the ryy pass and clears the
memory again. A soft reset of the line ends its job at once, with no done
pulse, and leaves the memory as it is. Global reset ends every job.

Registers and table window
~~~~~~~~~~~~~~~~~~~~~~~~~~

``COR_CFG0``, ``COR_CFG1``, ``COR_CMD`` and ``COR_STATUS`` are line registers
at offsets 0x050 to 0x05C, and the line's 350 words are the ``cor`` table
window at line offset 0x01000, two APB words per entry. Their fields, the
refusals and the COR_DONE interrupt (line ``IRQ_STATUS`` bit 9) are specified
in the interface specification (sections "Line registers", "Two-word
entries", "Interrupts" and "Meeting requests"). DONE in ``COR_STATUS`` is set
by the done pulse and cleared by the next start. Table reads are allowed
during a job. A word that the start's clear has not reached yet still reads
its value from before the start.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``tim_teq_valid``, ``tim_teq_beat``
     - in
     - tagged beats, as the TEQ takes them
   * - ``ctl_line_cmd``
     - in
     - ``soft_reset`` per line
   * - ``ctl_cor_cfg``
     - in
     - ``gmb_cor_cfg_t`` per line, from ``COR_CFG0`` and ``COR_CFG1``
   * - ``ctl_cor_start``
     - in
     - start pulse per line
   * - ``cor_ctl_busy``, ``cor_ctl_done``, ``cor_ctl_saturated``
     - out
     - per line: job running (the hold), done pulse, sticky saturation
   * - ``cor_ref_rd_valid``, ``cor_ref_rd_line``, ``cor_ref_rd_word``
     - out
     - reference read, word index in the line's window
   * - ``ref_cor_rd_data``
     - in
     - the word, exactly two cycles after the request
   * - ``slv_cor_rd_valid``, ``slv_cor_rd_line``, ``slv_cor_rd_addr``
     - in
     - solver read
   * - ``cor_slv_rd_data``
     - out
     - the 48-bit word, exactly two cycles after the request
   * - ``ctl_cor_tbl_valid``, ``ctl_tbl_req``, ``cor_ctl_tbl_ack``,
       ``cor_ctl_tbl_rsp``
     - in, out
     - table window, entry = word, 48-bit data sign-extended in ``rdata``

The reference RAM serves the correlator first. The request is registered in
the framer buffer and takes the port in the next cycle, ahead of a table
access and of the framer's own reference reads, which wait for a free cycle.

Implementation
--------------

Schedule
~~~~~~~~

The serializer takes one sample per cycle, so a CPE beat takes two cycles.
A sample of a line in setup or run issues at most one reference read: for a
run c sample the reference sample of the current operand, and for an rxx sample
its feed. The record then waits three cycles for the read data and enters an
8-entry queue.

A record of a running pass is worked as five items of eight lags. Each lane
group of eight takes one item per cycle. The CPE has one group and needs 10
cycles per beat. The line card has two groups. The second group may start the
next record in the cycle the first group finishes the head record, if the two
records belong to different lines, so four samples need 10 cycles. That
leaves one cycle in 11 for sample clocks that run fast. A setup record takes
one cycle.

A record leaves the queue with its last item, and only then is its feed
pushed into the line's history. Records of one line are never worked in the
same cycle, so all items of a record see the same history.

Lanes
~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - operands
     - current operand and eight history values, registered
   * - product
     - eight 16 x 16 products
   * - shift
     - round and shift, zero for lags out of range
   * - read
     - the accumulators of the item's line and lags
   * - add
     - sat48 add (or load at the first sample), written back

An accumulator is touched again at the earliest three cycles later, so the
read stage never needs the value that the add stage is writing. The checker
asserts it.

A pass end travels as a marker behind the last products of the pass. When it
leaves the add stage, the line's write-back is queued.

A clamp in the add stage is registered once before it reaches the line's
SATURATED flag, because the 49-bit sum and its range test take the whole
cycle. The flag is therefore set two cycles after the add, and a clamp in the
memory update sets it in the next cycle. Both come before the job's done
pulse, since the write-back of the last pass follows its last add and ends
with the done pulse.

The memory update takes its accumulator word and its bank select while its
read waits, so that its add starts from registers.

Memory
~~~~~~

The memory is two one-port banks, even and odd words, each
NUM_LINES x 256 words of 48 bits. In each bank a solver read wins, a table
access comes next, and the engine takes what is left. The solver reads in
address order, so during a burst it takes each bank at most two cycles in a
row, and a table access waits a few cycles at most.

The engine zeroes a started line's 350 words, one write per free cycle, and
adds each finished pass into memory with a read, a saturating add and a write
per word, which is three cycles per word. It serves clears before
write-backs and lower lines first. Four lines that end a pass together are
written back in under 500 cycles plus any solver burst, well inside one
setup period. The checker asserts that a write-back and a clear are always
finished before the line's next pass starts.

Checker
-------

``gmb_cor_chk`` asserts that:

* a beat arrives only after the serializer has finished the previous one,
* the queue never overflows, and every record leaves within its budget of 11
  cycles per beat,
* two lane groups never work the same line and item in one cycle, and an accumulator
  is never read while its previous update is still in the add stage,
* an accumulator never wraps: the add result has the sign of the true sum,
* each bank sees at most one access per cycle, and a solver read is never
  delayed, with its data two cycles after the request,
* a table request is acknowledged within 16 cycles,
* no pass starts while the line's clear or write-back is still pending.
