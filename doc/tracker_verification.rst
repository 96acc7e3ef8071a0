Pilot tracker verification
==========================

We check the pilot tracker against a bit-exact C model written from the Pilot
tracker specification alone. The model takes the same tagged samples, register
accesses and line configuration as the RTL, in the same order, and predicts
every VCXO word, slip and stuff request, lock event, rotor slope and register
value. It has no notion of clock cycles, so everything that depends on cycle
timing comes in through the tags, as it does for the RTL.

Reference model
---------------

The model is in ``dv/model/gmb_trk_model.c``. It follows the specification
step by step in 128-bit integer arithmetic: the coefficient CORDIC and the
reciprocal, the 50-bit Goertzel recursion and the 40-bit bins, the phase
CORDIC, the timing error, and the per-symbol update with its start symbol,
acquisition, capture average, PI gears, lock counting, pending rule and slope.
If a Goertzel state ever needs more than 50 bits, the model reports an error,
so a wrap cannot go unnoticed.

The same file holds the stimulus that the testbench and the model-only lock
run share:

* a pilot line, which sends up to two pilots with a cyclic prefix and white
  noise, sampled by a clock that runs at the line's fixed offset plus 0.01 ppm
  per LSB of the VCXO word. It keeps the far-end time of every sample it
  returns, in transmitter samples.
* a lock meter, which measures the lock target as the specification defines
  it (below),
* a closed-loop runner, which applies the framer's timing rules on its own and
  delivers each request and VCXO word 64 samples after the symbol's last kept
  sample. That is always after the next period has begun, so a request applies
  one symbol later, as in the RTL.

The pilot SNR is the bin SNR, so at 30 dB the noise per sample is
A sqrt(N / 4000) for pilot amplitude A. The pilots sit at N/8 and N/4 with
MIX = 0, and the gains are computed from the specification's formulas for the
line's N and CE.

Lock meter
~~~~~~~~~~

The meter is fed at every last kept sample, after the model has taken it. It
takes the true delay of a symbol as the far-end time halfway between its first
and last kept sample, less the same point of the nearest ideal window (CE to
N + CE - 1 of a transmitter period). For the capture symbols it averages the
true delay less the moves applied from the first capture symbol's period start
up to that symbol. This is the delay the loop holds. The error of every symbol
after the lock pulse is its true delay less the held delay, and the figure is
the RMS of these errors (not about their mean). The lock symbol is the value
of ``SYMBOLS`` at the pulse, so the start symbol counts as 1.

For example, at N = 16,384 and CE = 1,280 with the reset gears, the capture
symbols are 10 to 41, the loop locks at symbol 80, and the RMS is taken over
symbols 81 onward.

Goertzel bins against NumPy
---------------------------

``dv/model/check_goertzel.py`` builds the model on its own and compares it with
NumPy in about a second:

.. code-block:: text

   python3 dv/model/check_goertzel.py

.. list-table::
   :header-rows: 1

   * - Check
     - Cases
     - Result
   * - COS and SIN against 2^36 cos w and sin w, R against floor(2^40 / k)
     - every tone at N = 16,384
     - worst 0.646 LSB, reciprocals exact
   * - bins against ``numpy.fft.fft`` and the specification's bound
     - N = 512, 2,048, 8,192 and 16,384, 5 to 13 tones each, full-scale tone,
       random and worst-case inputs (87 bins)
     - worst 0.18 of the bound
   * - largest Goertzel state
     - the same
     - 2^47.70, below 2^48
   * - highest tone (k = 8,191) at full scale, N = 16,384
     - one
     - error 5.1 x 10^6 against a bound of 6.3 x 10^7, state 2^46.96
   * - phase against ``numpy.arctan2``
     - 2,507 bins
     - worst 5.7 x 2^-32 turn for \|X\| >= 2^20

The earlier bound, 2^-33 sum \|x\| / sin^2 w + 2N, left out the phase ramp that
the detuned resonator builds up over a symbol. A scan of every tone within 600
of either end of the band at N = 16,384 and every 97th tone between, with the
full-scale tone and the worst-case input (2,544 bins), put 587 bins over it, by
up to 3.1 times. The same bins reach at most 0.19 of the present bound.

Unit testbench
--------------

``dv/unit/trk`` drives ``gmb_trk`` in both builds, the CPE first and then the
line card, because the model keeps one state. Each case resets the tracker and
writes its registers, including ``CAPTURE`` and these refused accesses: MIX =
257, LOCK = 0, CAPTURE = 6, a write to TIMING and a write to an unlisted word.
It reads words 14, 15, 26, 31, 52 and 63, which must answer with an error and
read as 0. It then waits for the coefficient jobs, compares the registers,
coefficients and reciprocals, and enables the lines.

The testbench contains its own framer timing stage. It counts every sample
into periods of D + N, raises the tag markers and events, and applies a
tracker request at the first period start that it generates after the request
pulse. A stuff in a period with D = 0 is refused and shows ``ev_stuff`` and
``ev_stuff_refused``. A case can also script tag events at the period start of
a symbol (``ev_bank``, ``ev_offset`` with a real offset, ``ev_frame``) and
register writes halfway through a symbol. Every scripted event checks that
the model is in the gear the case meant it for. Beats go out every 11 cycles
per line, and the VCXO word is applied to the pilot line on its update strobe.

These checks run on every symbol of every line:

* at each update strobe, the VCXO word against the model, then a read of
  STATUS, TIMING, FREQ, WORD, PHASE, ERROR, SYMBOLS and all four bins (the
  pending bits of STATUS are masked, because a period start may clear them
  between the update and the read),
* at each last kept sample, the counts of updates, slip and stuff requests,
  locks and lock losses so far, and the slope output against the model,
* on every request pulse, that no request of the line is still waiting at the
  framer.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - Frame
     - Stimulus
     - Symbols
   * - ``cpe_plus_100ppm``, ``cpe_minus_100ppm``
     - CPE
     - N = 16,384, CE = 1,280
     - +-100 ppm, 30 dB, reset gears, lock target measured
     - 110
   * - ``slips_ce0``, ``stuffs_ce0``
     - CPE
     - N = 2,048, CE = 0
     - gains 0, no acquisition or wide gear, one capture symbol, +-171 ppm
       (0.35 sample per symbol)
     - 24
   * - ``slips_ce1280``, ``stuffs_ce1280``
     - CPE
     - N = 2,048, CE = 1,280
     - as above at +-105 ppm, and the framer drops every request made
       during symbols 8 to 13 (at least two), which the tracker must forget
       one period after it should have applied and then ask for again
     - 24
   * - ``highest_tone``
     - CPE
     - N = 16,384, CE = 0
     - pilot 1 at k = 8,191 at full scale, no noise, pilot 0 off
     - 3
   * - ``events``
     - CPE
     - N = 512, CE = 32
     - +100 ppm, gears of 4, 4 and 6 symbols, ``ev_bank`` in acquisition
       (symbol 2) and capture (6), ``ev_offset`` of 3 samples (24),
       LOSS_THRESH = 0 until lock is lost (28 to 36), a PILOT1 write (46),
       ``ev_frame`` (50)
     - 72
   * - ``line_card``
     - line card
     - N = 8,192, CE = 640
     - four lines at +100, -60, +25 and -100 ppm, gears of 2, 2 and 3
       symbols, lock after 2
     - 12

Symbols are counted from 0 at the first symbol after the lines are enabled.
The loop is armed until the period start of symbol 1, so symbol 0 is never
measured and symbol 1 is the start symbol.
With the loop gains at zero the framer alone follows the drift, so the slip
and stuff cases produce a request every two to three symbols. At CE = 0 the
first stuff is refused and the stuff hold then keeps the tracker from asking
again, since T never comes back without loop gains. The lock cases print ``GMB-TRK lock_symbols=<n> rms_error=<x>`` and
fail unless lock comes within 100 symbols and the RMS error after lock is
under 0.01 sample. ``+TRK_CASE=<name>`` runs one case alone (the run then
fails on its check count), and ``+TRK_ERRORS=<n>`` shows more than the first
20 errors of a case. The run ends with ``GMB-RESULT PASS trk checks=<n>`` only
if every check passed. ``make unit-trk`` runs it in the simulator and in
Verilator, in about two minutes each.

Top-level tests
---------------

The top-level testbench runs the tracker inside the whole block. The block
model contains the tracker model, so every VCXO strobe, request, slope and
interrupt is compared bit for bit, and a request that went astray shows in the
framer, FEQ and demapper outputs at once. Register reads at a quiescent point
are compared as well. In traffic the model leaves the tracker's read-only words
to the test, because their values depend on when the update ran, and it never
predicts ``DROPS``, because the Goertzel queue drops beats on cycle timing that
the model does not see.

.. list-table::
   :header-rows: 1

   * - Test
     - Frame
     - Stimulus
     - Checks of its own
   * - ``track``
     - N = 4,096, CE = 640
     - +-100 ppm, 30 dB, reset gears
     - lock target (see the test plan)
   * - ``track_expiry``
     - N = 2,048, CE = 64
     - gains 0, no acquisition or wide gear, one capture symbol, line 0 at
       +171 ppm, a correlation job on line 0 from symbol 14 that outlasts
       the test. In the line card line 1 runs at -171 ppm beside it.
     - timing of every request, below
   * - ``track_drops``
     - N = 512, CE = 0
     - a noiseless periodic signal, gears of 0 and 1 symbol, beats every
       8 cycles (CPE) or 2 cycles (line card) for 40 or 6 symbols, then a
       restart of the loop from idle
     - ``DROPS``, ``SYMBOLS`` and the bins, below
   * - ``track_gears``
     - N = 512, CE = 40
     - +100 ppm, 30 dB, ``VCXO_START`` = 300, ``MIX`` = 96, reset gears to
       lock, then gears of 4 and 6 symbols and the steps listed below
     - each gear and lock state is reached within its symbol limit
   * - ``track_limits``
     - N = 512, CE = 40
     - +100 ppm, 30 dB, reset gears, starts from idle with ``VCXO_START`` =
       0x7FFF and 0x8000 for 12 symbols each, then 0
     - the loop locks again after the last start
   * - ``track_arm``
     - N = 512, CE = 16
     - +-100 ppm, 30 dB, reset gears. ``PILOT0``, ``PILOT1`` and then
       ``CTRL`` with TRACK in the first cycle after the second pilot write,
       a beat or two before a period start
     - lock target, with the start symbol two period starts later
   * - ``track_pilot_off``
     - N = 512, CE = 40
     - -100 ppm, 30 dB, reset gears to lock, then pilot 0 switched off
     - ``BIN0_RE`` and ``BIN0_IM`` read 0 once the loop restarted, and the
       loop locks on pilot 1 alone
   * - ``track_top_tone``
     - N = 512, CE = 40 (``track_top_tone_n16k`` and ``track_top_tone_n8k``
       in ``make track-full`` at N = 16,384 and 8,192)
     - +-100 ppm, pilot 1 on the highest tone (k = N/2 - 1) at 7/8 of full
       scale at the Goertzel input, the data tones divided by 8 so that
       nothing clips, pilot 0 at N/8 at 30 dB
     - lock target, from acquisition through lock
   * - ``track_empty_tone``
     - N = 512, CE = 40
     - +100 ppm, ``MIX`` = 96, lock, then pilot 1 moved to the highest tone
       (k = 255, no signal there) for 8 symbols, moved back, and a start from
       idle at ``VCXO_START`` = -200
     - the loop locks again

``track_expiry`` watches the requests through the registers. It reads
``SYMBOLS``, the tracker's ``STATUS``, the line's ``STATUS`` and
``COR_STATUS`` in a loop and keeps the reads only when ``SYMBOLS`` did not
change between its two reads. A request made by the update of symbol q
raises the tracker's pending bit with ``SYMBOLS`` = s. Because the update of
a symbol runs about 250 cycles after its last kept sample, the period start
of symbol q + 2 comes before the update of q + 1. This gives the rules the
test checks:

* A request that control took (the line's pending bit of the same kind was
  seen) clears with ``SYMBOLS`` still at s, and the next request comes no
  earlier than s + 2.
* A request that control dropped clears with ``SYMBOLS`` = s + 1, at the
  period start of q + 3, and the next request comes no earlier than s + 3.
* A request is dropped only while ``COR_STATUS.BUSY`` is set.

Line 0 must show at least three taken and two dropped requests, and line 1
of the line card at least five taken and none dropped. Line 0 showed 4 taken
and 4 dropped requests in both builds, and line 1 took 8 (a ninth was still
pending at the end). The job is started with the line held quiet for 2,000
cycles, so every request before it has reached control, and it never ends
during the test. The model cannot tell on which side of a job's end a request
lands, and a request there would make the run depend on it.

``track_drops`` runs a signal whose symbols are all the same, so every
measured symbol gives the same bins, T stays 0, the VCXO word never changes
and no request is made. Whether a symbol was measured is then visible only
in ``SYMBOLS``, and the model can count every symbol without drifting from
the block. After the burst the test checks that ``DROPS`` is not 0 and not
above the kept samples of the burst, that at least one symbol was not
measured, that each unmeasured symbol lost at least one beat, and that the
bins equal those before the burst, which shows that the states started again
from zero. In the CPE each symbol end adds four cycles of bin work at a beat
every 8 cycles and a dropped beat frees eight, so the queue overflows at most
once per symbol. There ``DROPS`` must be exactly two samples for each
unmeasured symbol. The loop is then restarted from idle (``TRACK`` cleared
and set), which clears ``SYMBOLS`` in block and model alike, and six more
symbols are compared with the model, with ``DROPS`` unchanged.

``track_gears`` drives the gear and lock registers at N = 512, where a
symbol lasts 3,036 cycles in the CPE. It waits for each state by polling
``STATUS`` with a limit in symbols, and reads every loop register at a
quiescent point after each group, where the model compares them:

#. Lock with the reset gears from a start from idle.
#. With ``LOSS_THRESH`` = 0 the loop loses lock and goes to acquisition,
   then with ``ACQ_LEN`` = 0 to the wide gear, then with both lengths 0 it
   stays in the narrow gear. Each time it must lock again once
   ``LOSS_THRESH`` is back at 2^19.
#. A bank switch and an ``OFFSET`` write of 2 in the narrow gear, and a bank
   switch during a 32-symbol capture (``CAPTURE`` = 5), each of which takes
   a new reference.
#. Pilot 1 alone with ``MIX`` = 256, pilot 0 alone with ``MIX`` = 0, both
   pilots off for four symbols, then both on again.
#. ``TRACK`` cleared (``GEAR`` must read 0) and set again with
   ``VCXO_START`` = -200 and the reset gears.
#. The tracker's own refusals at a quiescent point: ``MIX`` = 257,
   ``LOCK_COUNT`` or ``LOSS_COUNT`` of 0, ``CAPTURE`` = 6, writes to
   ``STATUS``, ``DROPS``, a bin and seven unlisted words, reads of those
   words (PSLVERR and 0), a write with ``pstrb`` = 4'b0011, and bits
   outside the fields, which read as 0.
#. A frame change to CE = 8, which restarts the loop, and a soft reset of the
   line.

The pilot registers are written with the line held quiet for 2,000 cycles.
A pilot write drops the update in work and the records still queued, so a
symbol that ended within about four updates before it would lose its update
in the block while the model, which has no cycle time, has already made it.
The snapshots read the bins of a pilot that takes no part too, and the model
predicts 0 for them.

``track_arm`` places the pilot writes with the model's framer position, which
the testbench reads over DPI (``gmb_m_period_left``). It waits until the next
period start is at most two beats away, holds the line for the command quiet
time, writes both pilot registers and then ``CTRL`` with no idle cycle, and
starts the line again in the next cycle. The first kept sample after that
reaches the tracker while both coefficient jobs still run. On the previous
RTL and model, which took the first symbol after TRACK as the start symbol,
the same test fails at the first VCXO word (0xF007 from the block, 0xF6EE
from the model) and then on every demapper beat.

Lock figures
------------

``make lock`` runs the closed loop on the model alone, at N = 16,384 and
30 dB, for 200 symbols on noise seeds 1 to 256 for each CE and sign, 1,024
runs on two processes in about ten minutes. It prints a ``GMB-TRK`` line per
run and then the worst, 99th percentile (nearest rank) and median RMS error
of each condition, with the seed of the worst run. It stops starting runs
after an hour (``--budget``) and then says how many it ran. The figures of
the previous design come from the same script on that revision's model.

.. list-table::
   :header-rows: 1

   * - Design
     - CE
     - Offset
     - Lock after (symbols)
     - Worst RMS error (sample)
     - 99th percentile
     - Median
     - Runs missing a target
   * - before
     - 1,280
     - +100 ppm
     - 80 to 103
     - 0.0239
     - 0.0207
     - 0.0048
     - 9 of 256
   * - before
     - 1,280
     - -100 ppm
     - 80 to 99
     - 0.0204
     - 0.0184
     - 0.0048
     - 6 of 256
   * - before
     - 0
     - +100 ppm
     - 80 to 99
     - 0.3697
     - 0.0201
     - 0.0049
     - 13 of 256
   * - before
     - 0
     - -100 ppm
     - 80 to 88
     - 0.0203
     - 0.0145
     - 0.0050
     - 4 of 256
   * - after
     - 1,280
     - +100 ppm
     - 88 in every run
     - 0.0103
     - 0.0073
     - 0.0042
     - 1 of 256
   * - after
     - 1,280
     - -100 ppm
     - 88 in every run
     - 0.0078
     - 0.0073
     - 0.0043
     - 0 of 256
   * - after
     - 0
     - +100 ppm
     - 88 in every run
     - 0.0201
     - 0.0081
     - 0.0041
     - 1 of 256
   * - after
     - 0
     - -100 ppm
     - 88 in every run
     - 0.0082
     - 0.0074
     - 0.0042
     - 0 of 256

Lock comes at symbol 88 in every run, and 1,022 of the 1,024 runs stay under
0.01 sample. The two that do not are CE = 0 at +100 ppm with seed 23
(0.0201), where the noise of pilot 0's last acquisition symbols leaves about
200 VCXO LSBs of frequency error and the window drifts by a sample during
capture, and CE = 1,280 at +100 ppm with seed 86 (0.0103), where the offset
of the references averaged over the capture symbols alone is 0.0093. With
pilot 1 mixed into the second half of acquisition both stayed under the
target (0.0041 and 0.0099, and all 1,024 runs met it), but that revision
failed on the RTL at the top level (see `Results against the RTL`_). The
unit testbench measures the same way on the RTL's own words
(``cpe_plus_100ppm`` 0.0022 and ``cpe_minus_100ppm`` 0.0077 sample, over the
21 symbols after lock).

On the RTL at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make track-full`` runs the ``track`` test's procedure on the RTL at the
sizes below, outside CI, and collects the ``GMB-TRK`` lines in
``build/test/track-full.txt``. Every line starts at +100 or -100 ppm (line 0
takes the sign of the seed, or of ``+TRACK_SIGN``, and the sign alternates
from line to line), with
the reset gears, the gains of the tracker document for the line's N and CE,
and 30 dB pilot SNR. A run fails if lock comes after symbol 100, if the RMS
error over the 40 symbols after lock is 0.01 sample or more, or if any check
against the model fails. The lock symbol is ``SYMBOLS`` read at the block's
lock interrupt. The RMS error is taken from the symbol after it, with the
capture symbols given by the block's ``GEAR`` and ``CAPTURE`` registers, and
equals the model meter's figure whenever the model locks on the same symbol.
The symbol boundaries and moves come from the block model, so a run in which
the block model parts from the block cannot be judged. At CE = 0 no data
decisions are checked, because the held window then overlaps the next symbol
by a few samples. Each run at N = 16,384 or 8,192 takes about 16 million
cycles.

These figures are from the RTL of this revision:

.. list-table::
   :header-rows: 1

   * - Test and seed
     - Build
     - N, CE
     - Offset of each line (ppm)
     - Lock symbol
     - RMS error after lock (sample)
     - Result
   * - ``track_n16k_ce1280`` 2
     - CPE
     - 16,384, 1,280
     - -100
     - 88
     - 0.0027
     - passes
   * - ``track_n16k_worst`` 1
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0048
     - passes
   * - ``track_n16k_worst`` 2
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0054
     - passes
   * - ``track_n16k_worst`` 3
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0055
     - passes
   * - ``track_n16k_worst`` 4
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0031
     - passes
   * - ``track_n16k_worst`` 5
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0054
     - passes
   * - ``track_n16k_worst`` 6
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0013
     - passes
   * - ``track_n16k_worst`` 7
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0055
     - passes
   * - ``track_top_tone_n16k`` 1
     - CPE
     - 16,384, 1,280
     - +100
     - 88
     - 0.0018
     - passes
   * - ``track_top_tone_n8k`` 1
     - line card
     - 8,192, 640
     - +100
     - 88
     - 0.0010
     - passes

Lock came at symbol 88 in every run, and every check against the model
passed. ``track_n16k_ce1280`` seed 2 at -100 ppm, which ended at 0.0124
sample on the previous RTL, now ends at 0.0027. ``track_n16k_worst`` runs
CE = 1,280 at +100 ppm, the condition with the largest 99th percentile in
``make lock`` before the acquisition change, on eight seeds. The full-scale
pilot on the highest tone runs as ``track_top_tone_n16k`` (CPE) and
``track_top_tone_n8k`` (line card). Runs that are missing from the table were
not run on this revision for lack of time: ``track_n16k_worst`` seed 8,
the second seeds of the highest tone, and the older entries
(``track_n16k_ce1280`` seed 1, ``track_n16k_ce0``, ``track_n8k`` and
``track_n512``). On the previous RTL those older entries locked at symbol 80
with 0.0021 to 0.0090 sample in 23 of 24 line runs, the 24th being the
0.0124 above.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes the reading below.

* The lock check (step 10) uses the gear after step 9, so the last symbol of
  the wide gear already counts toward lock. The lock count is cleared when
  lock is declared.
* Acquisition after a loss of lock goes to the narrow gear when ``WIDE_LEN``
  is 0, as capture does.
* A pilot that takes no part in a measured symbol shows bins of 0, as well as
  phase and error 0.
* A restart or a stop abandons a symbol in progress. A symbol whose last kept
  sample came before the restart is still updated in the gear it was measured
  in, and the restart follows it.
* ``VCXO_START`` is a signed word. A bin of zero means both parts are zero.

Results against the RTL
-----------------------

Every coefficient, reciprocal, register access, bin, phase, VCXO word, request
and slope matches bit for bit. ``make unit-trk`` passes all 10,955 checks in
the simulator and in Verilator (11,189 before the armed start, which leaves
the first symbol of every case unmeasured). Its lock figures for
``cpe_plus_100ppm`` and ``cpe_minus_100ppm`` are quoted in `Lock figures`_.

At the top level the tracker's CI tests pass in the simulator. These cases
were handed back from the top-level tests and have been resolved:

* ``track_limits`` at ``VCXO_START`` = 0x8000 showed W staying at 0x8000. The
  block was right. The start update leaves W at ``VCXO_START`` and the first
  acquisition update then moves it as the model does. The block model still
  held two words of the locked loop that had not changed the port (a strobe
  marks a change only), and compared the new start against them. The block
  model now forgets such words when tracking stops or starts, because the
  port takes the ``VCXO`` register in between.
* ``track_drops`` fired ``dropped_symbol_not_measured`` in both builds. The
  block measured no symbol with a dropped sample. The checker judged the
  record at the head of the record queue instead of the record being pushed,
  and now judges the pushed one. In the CPE the burst drops one beat every
  second symbol (DROPS = 28, 14 beats at sequence numbers 20 to 46), and each
  dropped beat spoils exactly its own symbol. The last one falls in the
  symbol that is still open when the test reads the counters after its hold,
  so only 13 unmeasured symbols had ended by then. The test allows that one
  open symbol.

A test that set TRACK within about 60 cycles of its two pilot writes made
the block and the model part at CE = 0 and N = 16,384. The first symbol's
first kept sample came before the coefficient jobs ended, so the block took
no pilot in symbol 0 and started on symbol 1, while the model, which has no
cycle time, runs the jobs at once. The tests used to wait 2,000 cycles after
the pilot writes. The loop is now armed by the start and waits two period
starts, which the model counts in the tags as well, and ``track_arm`` sets
TRACK in the first cycle after the second pilot write with the next symbol
starting during the jobs.

The probe that moved pilot 1 to k = 255 at N = 512, where the source sends
nothing, for eight symbols in ``track_gears`` had the same cause. We rebuilt
it as ``track_empty_tone``, which runs the steps of ``track_gears`` up to the
probe. On the previous RTL and model it fails already at the pilot write
before the probe (pilot 1 switched off with the line resumed right after the
write): the block sends 0xD8ED where the model expects 0xE525, and every
demapper beat of that symbol differs. The line resumes as soon as the write
is made, so the next symbol's first kept sample reaches the tracker while the
coefficient job runs, and the block takes no pilot in it while the model
does. The Goertzel, phase and error arithmetic of the highest tone were not
at fault. On the present RTL the whole test passes, and so does
``track_top_tone``, with pilot 1 at full scale on the highest tone, from
acquisition through lock.

An intermediate revision mixed pilot 1 into the second half of acquisition.
It met the target in all 1,024 model runs, but on the RTL
``track_n16k_worst`` seed 2 (CE = 1,280, +100 ppm) locked at symbol 102 with
0.0212 sample, bit for bit with the model. The top-level source carries data
on every tone at the pilots' level, and at the full offset pilot 1 sits 0.4
bin off its tone, so the data next to it leaks into its bin. Its reference
from the start symbol was a wrap away, and the first mixed update pulled the
VCXO word from -9,304 to -7,158. The model's own lock run sends the pilots
alone, which is why it did not show there. That revision was taken out
again. Its other RTL runs were ``track_n16k_worst`` seeds 1, 3 and 4 (0.0072,
0.0042 and 0.0057 sample), ``track_n16k_ce1280`` seed 2 (0.0029),
``track_top_tone_n16k`` seed 1 (0.0008) and ``track_top_tone_n8k`` seed 1
(0.0010), all locked at symbol 88.

Bins of a pilot that takes no part read 0 now, in the RTL as in the model.
The RTL used to keep the Goertzel engine's last bins of such a pilot
(``BIN0`` = 0xFFFF1A1B, 0xFFFFFFFF in ``track_gears``), and the specification
did not say which was right. ``track_pilot_off`` reads them.

Coverage
--------

``make coverage`` counts the tracker's lines and branches over the top-level
tests in Verilator. A run that fails writes no coverage, so ``track_drops``
and ``track_limits``, which were known failures when these figures were
taken, add nothing. We measured the
CPE build only, because the line-card coverage build did not finish in time.
On the tracker before the 32-symbol capture was merged, all CPE tests but
``noise_trained`` gave the same tracker figures as ``track`` on seeds 1 and 2
alone, so on the merged tracker we ran those two for the first row and added
``track_gears`` and ``track_expiry`` for the second.

.. list-table::
   :header-rows: 1

   * - Tests (CPE, merged tracker)
     - Tracker lines
     - Tracker branches
   * - ``track`` seeds 1 and 2
     - 1,018 of 1,086 (93.7%)
     - 475 of 533 (89.1%)
   * - with ``track_gears`` and ``track_expiry``
     - 1,061 of 1,086 (97.7%)
     - 505 of 533 (94.7%)

On the tracker before the merge the figures were 93.2% and 88.7% for all CPE
tests, and 97.6% and 94.5% with an earlier ``track_gears`` that still held
the starts now in ``track_limits``. No exclusion was added. The line card is
still to be measured with ``make coverage``.

These figures are from before the armed start, the acquisition change and
the new tests, and coverage was not measured again after them.
