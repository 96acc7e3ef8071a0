Gambrel-EQ interface specification
==================================

Gambrel-EQ is the receive equalizer between the AFE and the demapper of a VDSL2
receiver. AFE samples enter on a real-time stream, pass the time-domain
equalizer (TEQ), lose their cyclic extension in the framer and leave for the
FFT engine. The FFT engine returns tones, which the frequency-domain equalizer
(FEQ) scales and rotates one tap per tone and sends to the demapper with their
slicer decision error. Firmware programs the block over APB4.

This document gives everything that can be seen at the ports and registers. It
is the reference for the C model and the tests. The unit documents explain how
the units reach this behaviour.

Builds
------

One RTL source serves both builds. The core ``gmb_eq_core`` takes the build
parameters, and two thin tops fix them.

.. list-table::
   :header-rows: 1

   * - Parameter
     - CPE (``gmb_eq_cpe``)
     - Line card (``gmb_eq_lc``)
   * - Lines
     - 1
     - 4
   * - Largest FFT size N
     - 16,384
     - 8,192
   * - Tones per line
     - up to 8,192
     - up to 4,096
   * - AFE beat
     - two consecutive samples
     - one sample, line in TID
   * - Sample rate per line at the largest N
     - 70.656 MS/s
     - 35.328 MS/s
   * - TEQ multipliers
     - 8
     - 16
   * - Correlator lanes
     - 8
     - 16

Every line runs any FFT size N = 2^L with L from 9 to the build's largest. The
sample rate scales with N, so the rates above are the most the logic carries.

Clock and reset
---------------

The block runs on one clock, ``clk``, at 388.608 MHz. There is one
asynchronous active-low reset, ``rst_n``. Its release is synchronized inside the
block by two flops, so the internal reset is released at the second rising edge
of ``clk`` after ``rst_n`` rises, and the ports can take a transfer at the
third. While the logic is in reset every port refuses
transfers: ``s_afe_tready``, ``s_fft_tready`` and ``pready`` are low and every
``tvalid`` output, ``irq`` and ``vcxo_update`` are low. An APB transfer started
during reset completes at the fourth rising edge of ``clk`` after ``rst_n``
rises.

Global reset clears every register to its reset value, empties every buffer and
FIFO, and sets the generation, epoch and sequence number of every line to zero.
The FEQ gains are registers, and every ``GAIN[b]`` of every line resets to
65536 (unity gain), which reads back as 0x00010000. RAM contents (reference
symbol, FEQ coefficients, bit loading and accumulators, correlations) are not
cleared. Firmware must load the tables it uses before use, and a correlation
job clears its own line's words.

Each line also has a soft reset (``CMD.SOFT_RESET``), described under
`Soft reset`_.

Ports
-----

All streams follow AXI4-Stream. A transfer happens on a rising edge with
``tvalid`` and ``tready`` both high. Once ``tvalid`` is asserted the payload
holds until the transfer.

.. list-table:: Core ports (``gmb_eq_core``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``paddr``
     - in
     - 21
     - APB address (bytes)
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB byte strobes
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB response
   * - ``s_afe_tvalid``, ``s_afe_tready``
     - in, out
     - 1
     - AFE sample stream
   * - ``s_afe_tdata``
     - in
     - 32
     - sample 0 in [15:0], sample 1 in [31:16], two's complement
   * - ``s_afe_tid``
     - in
     - 2
     - line
   * - ``m_fft_tvalid``, ``m_fft_tready``
     - out, in
     - 1
     - samples to the FFT engine
   * - ``m_fft_tdata``
     - out
     - 48
     - sample 2j in [23:0], sample 2j+1 in [47:24]
   * - ``m_fft_tid``
     - out
     - 2
     - line
   * - ``m_fft_tuser``
     - out
     - 26
     - log2 N in [4:0], symbol tag in [25:5]
   * - ``m_fft_tlast``
     - out
     - 1
     - last beat of a symbol
   * - ``s_fft_tvalid``, ``s_fft_tready``
     - in, out
     - 1
     - tones from the FFT engine
   * - ``s_fft_tdata``
     - in
     - 64
     - real part in [31:0], imaginary part in [63:32]
   * - ``s_fft_tid``
     - in
     - 2
     - line
   * - ``s_fft_tuser``
     - in
     - 21
     - echoed symbol tag
   * - ``s_fft_tlast``
     - in
     - 1
     - last tone of a symbol
   * - ``m_dmp_tvalid``, ``m_dmp_tready``
     - out, in
     - 1
     - equalized tones to the demapper
   * - ``m_dmp_tdata``
     - out
     - 72
     - Z real [19:0], Z imaginary [39:20], E real [55:40], E imaginary [71:56]
   * - ``m_dmp_tid``
     - out
     - 2
     - line
   * - ``m_dmp_tuser``
     - out
     - 18
     - bit loading [3:0], error flag [4], tone index [17:5]
   * - ``m_dmp_tlast``
     - out
     - 1
     - last tone of a symbol
   * - ``vcxo_word``
     - out
     - 16 per line
     - VCXO control word, two's complement, 0.01 ppm per LSB, 0 is nominal,
       a positive word raises the sample rate
   * - ``vcxo_update``
     - out
     - 1 per line
     - one-cycle strobe when the word changes
   * - ``irq``
     - out
     - 1
     - level interrupt

The CPE top drops ``s_afe_tid`` (line 0). The line-card top narrows
``s_afe_tdata`` to 16 bits, which is sample 0. All other ports are the core's.
``vcxo_word`` is packed with line l in bits [16l+15:16l].

AFE stream
~~~~~~~~~~

The AFE port is real time. ``s_afe_tready`` is high whenever the block is out of
reset and its input FIFO has room, and at the contracted rate the FIFO never
fills. The contracted rate is one beat per line per 11 cycles at the nominal
sample rate plus 200 ppm. In the CPE a beat carries two consecutive samples of
line 0, the earlier in [15:0]. In the line card a beat carries one sample of
line ``s_afe_tid``. A beat for a line that is not enabled, or for a line number
the build does not have, is accepted and discarded. A full input FIFO sets the
global ``AFE_OVERRUN`` status bit.

FFT out stream
~~~~~~~~~~~~~~

Each symbol goes out as N/2 beats of two samples in time order, the earlier
sample in [23:0], with ``m_fft_tlast`` on the last beat. ``m_fft_tid`` and
``m_fft_tuser`` hold for the whole symbol. The symbol tag is:

.. list-table:: Symbol tag (21 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``seq``
     - sequence number (data symbol) or reference count (reference symbol)
   * - [19:16]
     - ``gen``
     - generation of the line when the symbol was taken
   * - [20]
     - ``ref_sym``
     - 1 for a reference symbol

Symbols of all lines leave in commit order, and a symbol once started is sent
to its end with no beat of another symbol in between. The stream may pause
(``m_fft_tvalid`` low) inside a symbol.

FFT return stream
~~~~~~~~~~~~~~~~~

The FFT engine returns each symbol as N/2 tones k = 0 .. N/2-1 in natural
order, one tone per beat, with ``s_fft_tlast`` on the last, the line in
``s_fft_tid`` and the symbol's tag echoed in ``s_fft_tuser``. It returns symbols
in the order it received them. Tones are signed 32-bit integers in any scaling
that the FEQ coefficients absorb. The FEQ copes with a faulty return stream as
described under `FEQ framing`_.

Demapper stream
~~~~~~~~~~~~~~~

For every tone of every data symbol that the FEQ accepts, one beat goes to the
demapper in tone order with ``m_dmp_tlast`` on the last tone, the line in
``m_dmp_tid``, the tone index and bit loading in ``m_dmp_tuser``. Z is the
equalized tone and E the slicer error, both on the constellation's odd-integer
grid with 10 fraction bits. Reference symbols are never sent to the demapper.

Framer
------

Symbol timing
~~~~~~~~~~~~~

The framer's timing stage counts the accepted samples of each enabled line in
symbol periods. A period is P = D + N samples: D discarded samples followed by
the N kept samples. Normally D = CE, the line's cyclic extension. At the first
sample of a period the timing stage applies, in this order:

#. the frame configuration (``FRAME.LOG2N``, ``FRAME.CE``) if it differs
   from the frame in use,
#. a pending symbol offset o: D = CE + o for this period only,
#. a pending slip: D = D + 1, or a pending stuff: D = D - 1 if D > 0, else the
   stuff is refused and D is unchanged,
#. a pending TEQ bank switch: the line's active bank flips.

Each of these is an event of the period and is reported in every sample tag of
the period. A ``FRAME`` write equal to the frame in use therefore has no
effect of its own and raises no ``FRAME_APPLIED``. An offset, a bank switch or
both at one period start increment the line's TEQ epoch once (4 bits,
wrapping). Every period increments the line's sequence number (16 bits,
wrapping), whether its symbol is kept or dropped. The first period after the
line is enabled or soft-reset has sequence number one higher than the last, and
the first one after global reset has number 0.

So a slip makes the line's symbol window start one sample later for good, a
stuff one sample earlier, and an offset o starts it o samples later. A request
made through ``CMD`` or ``OFFSET`` applies at the first period start that the
timing stage reaches after the APB write completes. The input FIFO can hold
samples accepted up to 32 cycles earlier, so a period start accepted at the AFE
port in the cycle in which the write completes or within 32 cycles before it
may or may not see it. Outside that window the outcome is fixed. Writes to
``CTRL.ENABLE``, ``CMD.SOFT_RESET``, ``TEQ.SHIFT`` and ``SLOPE`` act the same
way on the samples around them.

Setting ``CTRL.TRACK`` is different, because the tracker counts the period
starts of its arming (see `Pilot tracking`_) in the tags at the TEQ output,
which lags the AFE port. A period start accepted at the AFE port 18 cycles or
less before the write completes (13 in the line card), or later, counts toward
the two period starts. One accepted 19 to 51 cycles before (14 to 46) may or
may not count, and an earlier one does not.

Each input sample belongs to exactly one period and is kept at most once. A
line that is disabled discards its samples. Enabling it starts a new period at
the next sample.

Buffer and admission
~~~~~~~~~~~~~~~~~~~~

Kept TEQ outputs are written into the line's region of the framer buffer,
2 x N_max samples of 24 bits, where N_max is the build's largest N. A symbol is
admitted at its first kept sample only if its line's region has room for all N
samples and the line has fewer than four committed symbols waiting to be sent,
counting reference symbols that have not started toward the FFT engine. A
symbol counts as waiting from its commit until it starts toward the FFT
engine. Otherwise the whole symbol is dropped, nothing of
it is written, and the line's ``SYM_DROP`` event fires. A symbol is committed
at its last kept sample, and committing puts it at the end of the commit order
shared by all lines. If a line's open symbol is abandoned (the line is disabled
and later a new first kept sample arrives, or the line is soft-reset), nothing
of it is sent, and the abandoned symbol counts as dropped.

The read side sends the committed symbols in commit order. It starts a symbol
only when the FEQ's descriptor FIFO has a free slot, so a stalled FFT engine
fills the buffer, and later symbols are dropped whole. When the stall ends, the
stream resumes at a symbol boundary.

A symbol starts toward the FFT engine when the read side takes it from the
commit order. While ``m_fft_tready`` is high, its first beat is shown on
``m_fft`` 4 or 5 cycles later for a data symbol and 4 to 7 cycles later for
a reference symbol, whose reads yield the reference RAM to the correlator and
to table accesses. From the take on, the symbol no longer counts as waiting
and a soft reset no longer cancels it.

Reference symbol
~~~~~~~~~~~~~~~~

``CMD.REF_SEND`` puts the line's reference symbol into the commit order as if
committed at that moment (waiting, if the line has four committed symbols,
until one has started toward the FFT engine). It consists of the first N
samples of the line's reference window, where N is the line's current frame
size, each 16-bit value placed in bits [23:8] of the 24-bit sample with bits
[7:0] zero. Its tag has
``ref_sym`` set and carries the line's reference count, which starts at zero
after global reset and increments at every accepted ``CMD.REF_SEND``, so a
reference symbol cancelled by a soft reset still uses up its number. ``STATUS.REF_PENDING``
is set from the command until the last beat of the reference symbol has been
sent.

TEQ filter
----------

The TEQ filters every accepted sample of an enabled line, kept or not, with 32
taps:

  acc(n) = sum over i = 0 .. 31 of c_b,i x(n - i)

  y(n) = sat24( (acc(n) + h) >> s ),  h = 2^(s-1) for s > 0, h = 0 for s = 0

where x are the line's 16-bit samples, c_b,i the 18-bit taps of the bank b
named in the tag of sample n, s is ``TEQ.SHIFT`` and >> is an arithmetic shift.
The sum is exact. sat24 clamps to [-2^23, 2^23 - 1]. The delay line holds the
line's previously accepted samples and is zero after global reset and after the
line's soft reset. Unused taps are zero. The bank in use changes only at the
first sample of a period.

FEQ
---

Data path
~~~~~~~~~

For tone k of a data symbol of line l, with returned tone Y = (yr, yi), the
FEQ reads the coefficient C = (cr, ci) with right shift e, the tone's bit
loading b from the line's active loading bank, the gain g = ``GAIN[b]`` and the
symbol's rotor slope from its timing record. All values are two's complement
integers and every product is exact.

#. Coefficient: pr = yr cr - yi ci, pi = yr ci + yi cr, then
   ur = sat24(rs(pr, e)), ui = sat24(rs(pi, e)).
#. Gain: vr = sat24(rs(ur g, 16)), vi = sat24(rs(ui g, 16)).
#. Rotor: the phase index is i = ((k x slope + 2^19) >> 20) mod 4096, with
   k x slope taken modulo 2^32 as unsigned. With
   c = round(65536 cos(2 pi i / 4096)) and s = round(65536 sin(2 pi i / 4096))
   (rounded half away from zero), zr = sat20(rs(vr c + vi s, 16)) and
   zi = sat20(rs(vi c - vr s, 16)).
#. Slicer: D = slice(Z, b) below.
#. Error: er = sat16(zr - 1024 dr), ei = sat16(zi - 1024 di). For b = 0,
   E = 0.

Here rs(x, s) = (x + h) >> s with h as in the TEQ, and satW clamps to the
W-bit two's complement range. g = 65536 is unity gain. A slope of 0 gives
c = 65536 and s = 0, so the rotor passes the tone through.

The per-loading gain is applied after the coefficient so that a bit swap that
changes a tone's constellation takes effect with the swap. Coefficients stay
independent of the loading. A gain is below 2.0, so firmware puts a common
factor into the coefficients where the constellations need more. For example,
with constant-power constellations the coefficients carry a factor of 4 and
GAIN[b] = round(2^14 sqrt(E_b)), where E_b is the mean grid energy of b bits
(23,170, 51,811 and 106,180 for 2, 4 and 6 bits).

Slicer
~~~~~~

The slicer works per axis with the level function

  level(v, L) = clamp(2 floor(v / 2048) + 1, -L, L)

on a 20-bit component v (units of 2^-10), which picks the nearest odd integer
and rounds an exact even integer up.

.. list-table::
   :header-rows: 1

   * - Bits b
     - Decision (dr, di)
   * - 0
     - not sliced, D = 0, E = 0
   * - 1
     - (1, 1) if zr + zi >= 0, else (-1, -1)
   * - 3
     - (level(zr, 3), level(zi, 1))
   * - even b = 2m
     - (level(zr, 2^m - 1), level(zi, 2^m - 1))
   * - odd b = 2m + 1 >= 5
     - (level(zr, Lc), level(zi, Lc)) with Lc = 3 x 2^(m-1) - 1, then, if
       both \|dr\| and \|di\| exceed 2^m, the component with the smaller
       magnitude of Z is replaced by sign x (2^m - 1) (dr on a tie)

For b = 15 the largest level is 191, so Z in 20 bits has room for the
constellation and the noise around it.

Timing records
~~~~~~~~~~~~~~

Every admitted data symbol gets one timing record with its line, generation,
sequence number and rotor slope. The slope is the one in force for the line
in the cycle the symbol is committed: ``SLOPE`` while ``CTRL.TRACK`` is clear,
and the tracker's slope while it is set (see `Pilot tracking`_). For a data
symbol the FEQ
takes the line's oldest record, discarding records of an older generation or
an older sequence number, and waits if the line has none yet. If the oldest is
newer than the symbol, the symbol uses slope 0, the record stays, and
``REC_MISSING`` is raised. Reference symbols use no record.

Bit loading swap
~~~~~~~~~~~~~~~~

Each line has two loading banks. Writing ``LOAD_SWAP`` arms a swap for a target
sequence number t. The FEQ swaps the line's active loading bank just before the
first data symbol of that line whose sequence number s satisfies
(s - t) mod 2^16 < 2^15, disarms, and raises ``LOAD_SWAPPED``. Every tone of a
symbol therefore uses one bank.

Adaptation, error power and training
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A coefficient is stored with 16 guard bits below each 18-bit mantissa. The data
path and the register view use the 18-bit mantissas, and an APB write clears
the guard bits. The FEQ updates the stored coefficients itself in three
cases, each with the exact arithmetic of the FEQ unit document (sections
"Coefficient format", "Adaptation", "Error power" and "Training"):

* while ``CTRL.ADAPT`` is set, every tone with b > 0 of the line's data
  symbols updates its coefficient by decision-directed LMS with step
  2^-(``FEQ_ADAPT.STEP`` + 4),
* after ``CMD.EPOWER_START``, the next 2^E data symbols (E from
  ``FEQ_EPOWER``) add each tone's er^2 + ei^2 into its 48-bit accumulator,
  saturating, and EPOWER_DONE fires when the window is complete,
* after ``CMD.TRAIN_START``, the next 2^A data symbols whose TEQ epoch equals
  ``FEQ_TRAIN.EPOCH`` (A from ``FEQ_TRAIN``) are summed per tone into the
  accumulator. The line's next reference symbol then sets each tone's
  coefficient to ``FEQ_SCALE`` x X / Ybar, where X is the returned reference
  tone and Ybar the average, and TRAIN_DONE fires. A tone whose average is
  too small for a finite coefficient gets zero and is counted in
  ``FEQ_TRAIN_STATUS.ZERO_COUNT``.

ADAPT and STEP are taken at the start of each symbol. Reference symbols are
processed only by a line that waits for one after its average, and they never
use a timing record. A line whose ADAPT is clear and which neither trains nor
measures error power behaves exactly as without these features.

A tone accepted on the FFT return port in cycle t writes its sum, error power
or coefficient in cycle t + 35. An averaged symbol counts as added once the sum
of its last tone is written, and TRAIN_AVERAGED rises on the clock edge of that
write for the 2^A-th symbol. COEF_BUSY is set exactly while one of these holds:

* the FEQ receives a symbol of the line that adapts or sets initial
  coefficients, from its start (before its first tone is accepted) until its
  last tone is accepted,
* a coefficient write of such a symbol is still to come,
* TRAIN_AVERAGED is set, or the reference symbol has started and its last
  coefficient write is still to come.

Training sums and error power never set COEF_BUSY. Without ADAPT, COEF_BUSY
therefore stays clear during the average and rises on the same edge as
TRAIN_AVERAGED. For example, with A = 2 and the last tone of the fourth
averaged symbol accepted in cycle t, both bits are clear up to cycle t + 35,
both are set from cycle t + 36, and every sum read after a STATUS read that
shows TRAIN_AVERAGED is final. ``FEQ_TRAIN_STATUS.SYMBOLS`` counts an averaged
symbol when the FEQ starts it, so it already reads 4 while the fourth symbol's
tones arrive. A reference symbol of the line that returns after the fourth
symbol's last tone is held at the port until that symbol's last write and then
processed. TRAIN_AVERAGED falls when the reference symbol starts. Its last
coefficient write clears TRAIN_BUSY and COEF_BUSY on its clock edge, and
``IRQ_STATUS.TRAIN_DONE`` is set one cycle later.

FEQ framing
~~~~~~~~~~~

Each symbol that the framer starts pushes a descriptor (line, symbol tag, log2
N, TEQ epoch) into an 8-entry descriptor FIFO in the FEQ. At its first tone a
returned symbol is matched by line and tag against the FIFO. The match and the
retiring below take place while that tone waits at the port (``s_fft_tvalid``
high), before it is accepted. The read side can therefore start a ninth symbol
toward the FFT engine while the first tone of the oldest one still waits.

* If it matches the oldest descriptor, that descriptor is retired and the
  symbol is processed.
* If it matches a later descriptor, every older one is retired and raises
  ``DESC_SKIPPED`` once each, then the symbol is processed.
* If it matches none, its tones are discarded up to and including its TLAST,
  and ``SYM_UNMATCHED`` is raised.
* A symbol that ends (TLAST) before N/2 tones is closed toward the demapper:
  its last tone carries ``m_dmp_tlast`` and the error flag, and ``SYM_SHORT``
  is raised.
* A symbol still without TLAST at its tone N/2 - 1 is closed there, with
  ``m_dmp_tlast`` and without the error flag on that tone, and its further
  tones are discarded up to and including its TLAST. ``SYM_LONG`` is raised.
* A matched symbol whose generation is older than its line's current one is
  discarded without a status bit.

A lost TLAST therefore merges two returned symbols into one long symbol, the
second symbol is lost, and its descriptor is retired as skipped when the next
one matches. Every later symbol is processed normally.

Correlator
----------

The correlator sums the statistics that train a line's TEQ: the
autocorrelation ryy of the received samples, their cross-correlation c with
the line's reference symbol, and the autocorrelation rxx of the reference
symbol. It taps the samples of the timing stage before the TEQ and never
slows them down. Firmware sets up a job in ``COR_CFG0`` and ``COR_CFG1`` and
starts it with ``COR_CMD.START``, which clears the line's 350 correlation
words. The job then runs its passes over whole training periods, and
``COR_DONE`` fires once the last sum is in the ``cor`` table. Training runs
with CE = 0 on a periodic training signal. The passes, the period rules that
restart a pass, the exact arithmetic with its rounding shift and saturation,
and the word layout are given in the correlator unit document (sections
"Passes", "Period rules", "Arithmetic" and "Memory layout"), and the C model
follows them.

While a job runs (``COR_STATUS.BUSY``), the line's sample timing must stay
still, so slips, stuffs, offsets and frame changes are refused (see
`Meeting requests`_). A slip, stuff, offset or frame change that still takes
effect during a pass, such as one that was pending at the start, restarts
that pass. Any clamp in a sum sets ``COR_STATUS.SATURATED`` until the next
start. A saturated job still runs to its end, and software must treat it as
failed.

Pilot tracking
--------------

The pilot tracker measures up to two pilot tones in the kept TEQ output of
every symbol and keeps the line's sampling clock locked to the far end. Its
Goertzel arithmetic, loop gears, per-symbol update, requests, slope and
registers are given in the pilot tracker document (sections "Goertzel engine",
"Loop" and "Registers"), and the C model follows them. The tracker runs a
line's loop while ``CTRL.ENABLE`` and ``CTRL.TRACK`` are both set. Setting
TRACK hands the line's timing over to it:

* The tracker's slip and stuff requests become slips and stuffs of the line,
  exactly like ``CMD.SLIP`` and ``CMD.STUFF`` written in the same cycle, and
  show in ``STATUS.SLIP_PENDING`` and ``STATUS.STUFF_PENDING`` like them.
* A request is carried out only if no slip or stuff of the line is pending,
  ``COR_STATUS.BUSY`` is clear and no soft reset of the line is accepted in
  the same cycle. Otherwise it is dropped without a status bit. The tracker
  counts its request as pending until the period start where it should apply
  shows a slip, a stuff or a refused stuff, and forgets it one period later
  otherwise. After a refused stuff it asks for no further stuff until its
  timing is back within the request limit (see the pilot tracker document,
  section "Slip and stuff requests").
* ``CMD.SLIP`` and ``CMD.STUFF`` are refused with PSLVERR, so firmware and
  tracker never race for the window. A soft reset and the other command bits
  are accepted as usual.
* Every data symbol committed while TRACK is set takes the tracker's current
  slope into its timing record, in place of ``SLOPE``. The tracker's slope is
  zero while its loop is idle or waits for its start symbol, so the rotor
  stands still until the loop has a reference.
* ``vcxo_word`` takes every word that the tracker sends, once per measured
  symbol, and ``vcxo_update`` marks each change. Until the tracker's first
  word the port keeps the value it had. Writes to ``VCXO`` are refused with
  PSLVERR.
* The tracker's lock and loss of lock set ``IRQ_STATUS.LOCK`` and
  ``IRQ_STATUS.LOCK_LOST`` of the line.

Setting TRACK arms the loop, and it measures nothing until two period starts
of the line have passed and the line's coefficient jobs have ended. The first
symbol that begins after both is the first one it can take as its start
symbol. A pilot write while the line tracks restarts the loop and arms it in
the same way, and the updates of symbols that ended before the write but
were not yet made are dropped.
At the contracted sample rate the jobs always end before the second period
start, because a symbol lasts at least 2,816 cycles in the CPE and 5,632 in
the line card, while the jobs take about 340 cycles for one line and 1,400
for four. The start symbol therefore follows from the tags alone, and
firmware may set TRACK in the cycle after its last pilot write. ``STATUS.GEAR``
reads 1 while the loop is armed.

When TRACK is cleared, ``vcxo_word`` takes the ``VCXO`` register again, with a
strobe if the value differs, and symbols committed from the next cycle on use
``SLOPE``. A request that the tracker made before is not withdrawn.

A pilot that takes no part in a measured symbol (switched off, out of range,
or absent from the start symbol) shows 0 in its ``PHASE``, ``ERROR`` and
``BIN`` words for that symbol. For example, with pilot 0 switched off while
the line tracks, ``BIN0_RE`` and ``BIN0_IM`` read 0 from the first update
after the restart on, while ``BIN1_RE`` and ``BIN1_IM`` show pilot 1.

The tracker's registers sit in a 64-word window of each line (see
`Register map`_). Unlike the other windows, the tracker judges its own
accesses: a write to a read-only or unlisted word or with a value out of
range, and a read of an unlisted word, are answered with PSLVERR, and a
refused write changes nothing. A write with ``pstrb`` other than 4'b1111 is
refused as in every table.

For example, to track line 0 with pilots at k = 2,048 and 4,096 at N = 16,384,
firmware writes ``PILOT0`` = 0x10800 and ``PILOT1`` = 0x11000 at line offsets
0x00600 and 0x00604, loads the gains for the line's CE, and sets ``CTRL`` to
0x5, with no wait in between. The tracker's ``STATUS.GEAR`` then steps from 1
to 5, ``IRQ_STATUS.LOCK`` rises when the loop declares lock, and from then on
``vcxo_word``, slips and stuffs come from the tracker alone.

Soft reset
----------

Writing 1 to ``CMD.SOFT_RESET`` resets one line in one cycle. Other command
bits in the same write are ignored. The line's generation increments (4 bits,
wrapping), and:

* the timing stage starts a new period at the line's next sample and drops
  its pending slip, stuff, offset and bank switch,
* the TEQ delay line of the line is cleared,
* the line's open symbol in the buffer is abandoned, and its committed symbols
  that have not started toward the FFT engine (see `Buffer and admission`_)
  by the cycle in which the CMD write completes are never sent. Each of them
  counts as dropped (``SYM_DROP`` and ``DROP_COUNT``) when the read side
  reaches it in the commit order,
* a symbol of the line that has started toward the FFT engine is sent to its
  end,
* a returned symbol of the line whose first tone the FEQ accepted by the cycle
  in which the CMD write completes is processed to its end with the duties it
  started with. One whose first tone was waiting at the return port
  (``s_fft_tvalid`` high) in that cycle is either processed whole in the same
  way or discarded whole. Later returned symbols and timing records of the
  older generation are discarded by the FEQ,
* a pending reference send and an armed loading swap are cancelled,
* a running correlation job ends without ``COR_DONE``, and its words keep
  what they held,
* a tracker request of the line in the same cycle is dropped, and a running
  tracker loop restarts when the new generation reaches it,
* the line's solver job, queued or running, is aborted and ends with
  ``SLV_STATUS.RESULT`` = ABORTED and no interrupt, and its taps are not
  committed (see `TEQ training`_),
* a running training sequence ends at once without an event.

Registers, the TEQ banks and the active bank, the loading banks and the active
loading bank, tables and counters are kept. Other lines are not disturbed.

TEQ training
------------

A line's TEQ is trained in three steps: a correlation job, a solver job on the
correlations, and a bank switch together with a symbol offset. Firmware can
run each step itself (``COR_CMD``, ``SLV_CMD``, then ``CMD.BANK_SWITCH`` and
``OFFSET``), or start the line's training sequencer, which runs them in order
and can go on to train the FEQ and switch the line to data mode.

Training expects the line's active TEQ bank to pass the samples through (for
example tap 0 = 2^``TEQ.SHIFT`` and the other taps zero) and the pilot loop to
be locked before the correlation starts. The sequencer writes no taps of its
own, so firmware loads the pass-through bank.

Solver jobs
~~~~~~~~~~~

A job reads the line's 350 correlation words and finds the TEQ taps for the
best of D candidate delays. Its arithmetic, its result fields and the word
layout it expects are given in the solver document (sections "Job
parameters", "Result", "Correlation memory" and "Algorithm"), and the C model
follows them. The job fields come from the line's registers:

.. list-table::
   :header-rows: 1

   * - Job field
     - Register field
   * - ``taps``, ``window``, ``delays``
     - ``SLV_CFG0`` TAPS, WINDOW, DELAYS
   * - ``delay0``, ``iterations``
     - ``SLV_CFG1`` DELAY0, ITERATIONS
   * - ``cor_exp``, ``rxx_exp``
     - ``SLV_EXP0`` COR_EXP, RXX_EXP
   * - ``load_exp``, ``shift_exp``, ``pivot_exp``
     - ``SLV_EXP1`` LOAD_EXP, SHIFT_EXP, PIVOT_EXP
   * - ``line``, ``gen``
     - the line, and its generation when the job is offered

The words mean what the solver expects only if TAPS, WINDOW and DELAY0 equal
those of the correlation job that filled them and DELAYS is at most its
DELAYS. Control does not compare them.

Writing ``SLV_CMD.START`` starts a job. ``SLV_STATUS.BUSY`` is set from the
accepted write until the job ends, DONE is cleared by the start and set at the
end, and the result registers take the job's result at its end and keep it
until the next end. The jobs of all lines share one solver and run one at a
time, in the order in which they were started, so a job may wait for up to
three jobs of other lines before it runs.

.. list-table:: ``SLV_STATUS.RESULT``
   :header-rows: 1

   * - Code
     - Name
     - Outcome
   * - 0
     - OK
     - the taps are in the line's inactive bank and ``SLV_DONE`` fires
   * - 1
     - COND
     - conditioning flag, the banks are unchanged and ``SLV_FAILED`` fires
   * - 2
     - ALL_FAILED
     - every delay failed, the banks are unchanged and ``SLV_FAILED`` fires
   * - 3
     - ABORTED
     - a soft reset of the line met the job, no interrupt

With OK the solver writes taps 0 to L-1 of the result and zero into taps L to
31 of the bank that is inactive when the job ends, all in one cycle. Taps are
applied as round(w x 2^s) with s in ``SLV_SCALE``, so firmware sets
``TEQ.SHIFT`` to suit s before it switches banks. ``SLV_DELAY``, ``SLV_MSE``,
``SLV_RESIDUAL`` and ``SLV_SCALE`` are zero unless RESULT is OK, and
``SLV_FAILED`` is valid with OK and ALL_FAILED and zero otherwise.

While a job is in flight (``SLV_STATUS.BUSY``), the line's correlation
restart, correlation table writes, bank switches, writes to its inactive TEQ
bank, a second job and changes of the job registers are refused with PSLVERR.
A job start is also refused while BANK_PENDING or ``COR_STATUS.BUSY`` is set.
So staged taps never go live without the offset that belongs to them, and
firmware's own taps are never overwritten by a job that was started before a
switch.

A soft reset of the line aborts its job. BUSY stays set until the solver ends
the job, within 64 cycles of the soft reset for a running job, and when it reaches the
head of the queue for a waiting one. The job then ends with RESULT = ABORTED,
zero in the other result registers, DONE set and no interrupt, and none of its
taps reaches a bank. A job that ends in the cycle in which the soft reset is
accepted has already committed its taps and ends normally.

``SLV_STATUS.REFUSED`` is set, together with DONE and ``SLV_FAILED``, if the
solver refuses a job. Control checks every field on the register write and
lets a line have one job at most, so a refusal is never expected. The result
registers then keep their values.

The solver's pivot test runs on a factorization of the unloaded Ryy, before
the diagonal loading is added for the solve. A silent or DC-only line
therefore ends with COND whatever the loading.

Training sequencer
~~~~~~~~~~~~~~~~~~

The training sequencer takes a line from a pass-through TEQ to data mode. It
runs the steps below in order, each exactly like the firmware command named in
it, and ``TSEQ_STATUS.STEP`` shows the code of the step in progress.

.. list-table::
   :header-rows: 1

   * - Code
     - Step
     - Action
     - The step ends
   * - 1
     - LOCK
     - none
     - in the first cycle in which the line counts as locked (see below), so
       at once while ``CTRL.TRACK`` is clear
   * - 2
     - CORRELATE
     - starts a correlation job with ``COR_CFG0`` and ``COR_CFG1``, like
       ``COR_CMD.START``
     - when the job ends (``COR_DONE``)
   * - 3
     - SOLVE
     - starts a solver job with the job registers, like ``SLV_CMD.START``
     - when the job ends
   * - 4
     - SWITCH
     - requests a bank switch and an offset in one cycle, like
       ``CMD.BANK_SWITCH`` and ``OFFSET`` written together
     - when BANK_PENDING and OFFSET_PENDING are both clear
   * - 5
     - AVERAGE
     - writes the line's current TEQ epoch (``STATUS.EPOCH``) into
       ``FEQ_TRAIN.EPOCH`` and starts FEQ training, like ``CMD.TRAIN_START``
     - when ``STATUS.TRAIN_AVERAGED`` is set
   * - 6
     - REFERENCE
     - requests the line's reference symbol, like ``CMD.REF_SEND``
     - at the edge that sets ``IRQ_STATUS.TRAIN_DONE``
   * - 7
     - DATA
     - writes ``FRAME`` with the LOG2N and CE of ``TSEQ_DATA``, like a
       ``FRAME`` write, then arms the loading swap and sets ``CTRL.ADAPT`` as
       ``TSEQ_DATA`` selects
     - when the new frame is applied, or with SWAP set when the loading swap
       has taken effect

The offset of SWITCH is

  o = (``SLV_DELAY.DELAY`` + ``TSEQ_CFG.ADJUST``) mod 2^15

and both the switch and the offset apply at the same period start, which
increments the TEQ epoch once and raises ``BANK_SWITCHED`` and
``OFFSET_APPLIED``. The offset follows from the chosen delay d. The TEQ output
at period position p approximates sum over j of b_j x(p - d - j), so an offset
of d moves the symbol window d samples later and kept sample q then sees sum
over j of b_j x(q - j), a circular convolution over the periodic training
symbol. ADJUST moves the window further. For example, with DELAY0 = 20 and a
best delay index of 5, DELAY is 25, and ADJUST = 0x7FFC (that is, -4) gives an
offset of 21.

AVERAGE trains on the epoch that SWITCH started when the two run in one
sequence, because a sequence allows no other bank switch or offset in
between. The FEQ then sums the next 2^A data symbols of that epoch (A from
``FEQ_TRAIN.LOG2_SYMBOLS``). REFERENCE asks the framer for the line's training
symbol only once the average is complete, so the reference symbol always
reaches the FEQ after the last averaged symbol. The FEQ then sets the initial
coefficients and raises ``TRAIN_DONE`` exactly as for firmware's own
commands.

DATA works in two stages. The sequencer first writes ``FRAME``, which raises
FRAME_PENDING, and the new frame applies at the next period start of the line
(``FRAME_APPLIED``). On the edge that sets ``IRQ_STATUS.FRAME_APPLIED``:

* with ``TSEQ_DATA.SWAP`` set, the sequencer arms the loading swap for the
  sequence number of the period that the new frame starts (the value that
  ``SEQ`` shows in that cycle), like a ``LOAD_SWAP`` write of that number,
  which ``LOAD_SWAP`` then reads back. The first data symbol with the new
  frame therefore uses the other loading bank,
* with SWAP clear and ``TSEQ_DATA.ADAPT`` set, ``CTRL.ADAPT`` is set. The
  line then adapts from the first data symbol that the FEQ starts after
  this edge, which can still be a symbol of the old frame,
* with SWAP clear, the step ends.

With SWAP set, the step ends on the edge that sets
``IRQ_STATUS.LOAD_SWAPPED``, and ``CTRL.ADAPT`` is set on that edge if
``TSEQ_DATA.ADAPT`` is set. The first data symbol with the new loading is
then equalized with the trained coefficients alone, and, if ADAPT was clear
before, adaptation starts with the next data symbol of the line. An accepted ``CTRL`` write in the cycle
in which the sequencer sets ADAPT stores the written value with ADAPT set.
Pilot tracking is not touched by the sequence. Note that the frame change
restarts the tracker's loop, which then locks again on its own.

A line counts as locked while ``CTRL.TRACK`` is clear, and while TRACK is set
only if its lock flag is set. Control keeps this flag for every line because
the tracker reports lock as events. The flag is cleared on the edge after any
of these:

* the tracker's loss of lock (the edge that sets ``IRQ_STATUS.LOCK_LOST``),
* an accepted write to ``PILOT0`` or ``PILOT1`` of the line,
* the line's ``CMD.SOFT_RESET``,
* an applied frame change (the edge that sets ``FRAME_APPLIED``),
* any change of ``CTRL.ENABLE`` and ``CTRL.TRACK`` both set.

Each of these restarts the tracker's loop. The flag is set on the edge that
sets ``IRQ_STATUS.LOCK``, unless a clear comes in the same cycle, and only if
the lock comes from the loop that runs now. The tracker tags its lock event
with the sequence number s of the symbol that declared it, and control keeps
a floor F and a guard flag per line:

* a soft reset sets F to ``SEQ`` + 1 (mod 2^16), with ``SEQ`` read in the
  cycle after the accepted write, and sets the guard,
* an applied frame change sets F to the sequence number of the period that
  the new frame starts (``SEQ`` in the cycle of ``FRAME_APPLIED``) and sets
  the guard,
* the guard clears once (``SEQ`` - F) mod 2^16 is between 16 and 2^15 - 1,
  that is 16 periods after F,
* while the guard is set, a lock event is taken only if
  (s - F) mod 2^16 < 2^15.

A lock declared by a symbol of the old generation or the old frame, which the
tracker can still finish after the clear, therefore raises ``IRQ_STATUS.LOCK``
but does not set the flag. The tracker finishes such a symbol well within 16
periods. The guard is clear after global reset, and a pilot write or an
ENABLE or TRACK change leaves F and the guard alone because the tracker drops
the loop's work in progress at once.

Starting and ranges
^^^^^^^^^^^^^^^^^^^

Writing ``TSEQ_CMD`` with START set starts the sequence at step FIRST and ends
it after step LAST, both from the same write. FIRST = 0 means LOCK and
LAST = 0 means SWITCH, so a write of 1 runs steps 1 to 4. Any single step can
be run alone with FIRST = LAST. A step that runs alone or first takes its
inputs from the registers as they are: SWITCH takes ``SLV_DELAY`` of the last
solver job, AVERAGE the current epoch, and REFERENCE needs an average that
firmware has completed.

The start is refused with PSLVERR, and nothing changes, if any of these holds
in the access cycle (FIRST and LAST after the zero rule):

.. list-table::
   :header-rows: 1

   * - Range
     - Refused while
   * - any
     - ``TSEQ_STATUS.BUSY``, ``SLV_STATUS.BUSY``, BANK_PENDING,
       OFFSET_PENDING or ``COR_STATUS.BUSY`` is set, ``CTRL.ENABLE`` is
       clear, or FIRST > LAST
   * - AVERAGE in the range
     - TRAIN_BUSY or EPOWER_BUSY is set
   * - REFERENCE in the range
     - REF_PENDING is set, or FIRST is REFERENCE and TRAIN_AVERAGED is clear
   * - LAST is AVERAGE or later
     - FRAME_PENDING is set
   * - DATA in the range
     - ``TSEQ_DATA.SWAP`` and LOAD_ARMED are set, or the LOG2N and CE of
       ``TSEQ_DATA`` equal those of ``FRAME``

A write to ``TSEQ_CMD`` with START clear has no effect. The last row makes
sure that DATA always sees a frame change, so it cannot wait for ever.

While the sequence runs, these writes of the line are refused with PSLVERR:
``COR_CMD``, ``SLV_CMD.START``, ``CMD.BANK_SWITCH``, ``OFFSET``, correlation table
writes, writes to the inactive TEQ bank, ``SLV_CFG0`` to ``SLV_EXP1``,
``TSEQ_CFG`` and ``TSEQ_DATA``. If LAST is AVERAGE or later, ``FRAME``,
``LOAD_SWAP``, ``FEQ_TRAIN``, ``CMD.TRAIN_START``, ``CMD.EPOWER_START`` and
``CMD.REF_SEND`` writes are refused as well. So the only frame change, bank
switch or offset during a sequence is its own.

Status and events
^^^^^^^^^^^^^^^^^

In ``TSEQ_STATUS``, BUSY is set from the accepted start until the end. DONE is
set at every end except a soft reset, and FAILED as well at a failed end, and
both are cleared by the next start. RESTARTS is cleared by the start. STEP
shows the step in progress and, after the end, the last step reached (LAST
after success, the failed step after a failure).

Every step that ends sets its STEP_DONE bit in ``TSEQ_IRQ_STATUS``, and a
failed step sets its STEP_FAILED bit. Step s + 1 issues its command in the
cycle after step s ends. At the end of the sequence the line's
``IRQ_STATUS.TSEQ_DONE`` is set on the same edge as the STEP_DONE bit of LAST,
and ``IRQ_STATUS.TSEQ_FAILED`` on the same edge as the failed step's
STEP_FAILED bit. The events of the commands themselves (``COR_DONE``,
``SLV_DONE`` or ``SLV_FAILED``, ``BANK_SWITCHED``, ``OFFSET_APPLIED``,
``TRAIN_DONE``, ``REF_SENT``, ``FRAME_APPLIED``, ``LOAD_SWAPPED``) are raised
as they would be for firmware's own commands.

A step fails in these cases, and the sequence then ends:

* CORRELATE, if ``COR_STATUS.SATURATED`` is set when the job ends,
* SOLVE, if the job ends with any RESULT other than OK,
* REFERENCE, if ``TRAIN_DONE`` has not come by the cycle in which the line's
  ``SEQ`` is 16 or more (mod 2^16) past its value in the cycle that issued the
  reference request. This ends the wait when the FFT engine loses the
  reference symbol or the FEQ discards it (``DESC_SKIPPED``,
  ``SYM_UNMATCHED``), because the line's data symbols keep the periods
  counting. Normally ``TRAIN_DONE`` comes within two or three periods,
* any step, if an accepted ``CTRL`` write clears ENABLE. The sequence ends on
  the edge that completes the write, which also clears ENABLE, even if the
  step would have ended in the same cycle, and no command of that cycle
  leaves.

A disable withdraws nothing that the sequence has already requested. A
running correlation or solver job, a pending bank switch, offset, reference
symbol or frame change, FEQ training and an armed loading swap carry on as if
firmware had requested them. A soft reset cancels what a soft reset cancels.

Special cases per step
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Step
     - Loss of lock
     - Soft reset of the line
   * - LOCK
     - the step keeps waiting
     - the sequence ends at once without an event
   * - CORRELATE
     - the job is started again at once, from its first pass, and RESTARTS
       goes up by one (saturating at 255)
     - as LOCK, and the job ends without ``COR_DONE``
   * - SOLVE
     - no effect
     - as LOCK, and the job ends with RESULT = ABORTED
   * - SWITCH
     - no effect
     - as LOCK, and a switch and offset that have not yet applied are dropped
   * - AVERAGE
     - no effect
     - as LOCK, and the FEQ training ends without an event
   * - REFERENCE
     - no effect
     - as LOCK, the reference send is cancelled if it has not started, and
       the FEQ training ends without an event
   * - DATA
     - no effect, the step's own frame change clears the lock flag
     - as LOCK, an armed loading swap is cancelled, ADAPT is not set by the
       sequence, and ``FRAME`` keeps the new value, so a frame change that has
       not yet applied still applies

A loss of lock is any cycle in which the line stops counting as locked. For
example, setting TRACK while the sequence correlates makes the line stop
counting as locked in the next cycle, so the job restarts and RESTARTS goes up
by one. After a soft reset BUSY is clear and the other ``TSEQ_STATUS`` fields
keep their values.

With LAST at AVERAGE or later, a frame change cannot meet the sequence other
than through its own DATA step, because the start is refused with
FRAME_PENDING set and ``FRAME`` writes are refused while it runs. With LAST at
SWITCH or earlier, a ``FRAME`` write during the sequence is taken as usual
(refused only during a correlation job). Its frame change clears the lock
flag like any other, so it restarts the job in CORRELATE and has no effect on
the sequence in the other steps.

Register map
------------

Address decoding
~~~~~~~~~~~~~~~~

``paddr`` is a byte address of 21 bits. Accesses must be word aligned.

.. list-table::
   :header-rows: 1

   * - ``paddr``
     - Region
   * - 0x000000 + 0x40000 x l
     - line l (0 .. 3), 256 KiB each
   * - 0x100000
     - global registers

Inside a line region:

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Content
   * - 0x00000
     - 256 B
     - line registers
   * - 0x00400
     - 32 words
     - TEQ bank 0, tap i at word i
   * - 0x00480
     - 32 words
     - TEQ bank 1
   * - 0x00500
     - 16 words
     - FEQ gain per bit loading b, at word b
   * - 0x00600
     - 64 words
     - pilot tracker, register r at word r, see `Pilot tracking`_
   * - 0x01000
     - 700 words
     - correlations, two words per entry (350 entries), see
       `Two-word entries`_
   * - 0x04000
     - N_max / 16 words
     - loading bank 0, tone 8w + j in bits [4j+3:4j] of word w
   * - 0x06000
     - N_max / 16 words
     - loading bank 1
   * - 0x08000
     - N_max / 2 words
     - reference symbol, sample 2w in [15:0] and 2w + 1 in [31:16] of word w
   * - 0x10000
     - N_max words
     - FEQ coefficients, two words per tone
   * - 0x20000
     - 2 x N_max words
     - FEQ accumulators, four words (two pairs) per tone, read-only

N_max is the build's largest N (16,384 for the CPE, 8,192 for the line card).
Table words past the build's size, line regions of lines the build does not
have, and every address not listed return PSLVERR.

APB timing and errors
~~~~~~~~~~~~~~~~~~~~~

A register access completes in its first access cycle (``pready`` high with
``penable``). A table access is served by inserting a bubble into the unit that
owns the table and completes within 20 cycles of its setup phase. The one
exception is a TEQ bank write to a line that has just been disabled, which
can take up to 40 cycles (see `Meeting requests`_). ``pslverr``
is raised, and a write has no effect, for: an unmapped or unaligned address, a
write with ``pstrb`` other than 4'b1111 to a table or command register, a write
to a read-only register, a value out of range, and a refused write as listed
below. Register writes honour ``pstrb`` byte by byte, except that ``CMD``,
``OFFSET``, ``LOAD_SWAP``, ``COR_CMD``, ``SLV_CMD`` and ``TSEQ_CMD`` are
command registers and refuse a write with partial strobes. Reserved bits are ignored on writes and read as 0. Reads of
write-only registers return 0.

Table words
~~~~~~~~~~~

A TEQ tap and an FEQ gain take bits [17:0] of the written word as an 18-bit
two's complement value, and the bits above are ignored. A read returns the
value sign-extended to 32 bits.

Two-word entries
~~~~~~~~~~~~~~~~

An FEQ coefficient is two words. Word 0 holds the real mantissa cr in [17:0],
sign-extended to 32 bits. Word 1 holds the imaginary mantissa ci in [17:0],
sign-extended to bit 23, and the right shift e in [29:24]. On writes only
these fields are taken, bits [17:0] of word 0 and bits [17:0] and [29:24] of
word 1, and the other bits are ignored. Reading word 0 reads
the whole entry and keeps word 1 in a snapshot register, and reading word 1
returns the snapshot. Writing word 0 keeps the value in a staging register,
and writing word 1 writes the whole entry from the staging register and word
1 at once. There is one snapshot and one staging register for the block, so
software reads or writes word 0 and then word 1 of the same entry with no other
two-word access in between. Reading word 1 alone returns the last snapshot.

An FEQ accumulator entry is two pairs of words, words 0 and 1 (pair 0) and
words 2 and 3 (pair 1). Each pair is a 64-bit value, low word first, and is
read like a coefficient: reading the low word keeps the high word in the same
snapshot register. While the line's accumulator holds training sums (from
``CMD.TRAIN_START`` until the next ``CMD.EPOWER_START``), pair 0 is the real
sum and pair 1 the imaginary sum, each a 39-bit value sign-extended to 64
bits. Otherwise pair 0 is the 48-bit error power and pair 1 is zero. After
global reset the accumulator holds error power.

The view is the line's, not the entry's, so an entry last written in the other
view (a tone that the current average or window has not reached yet, for
example) shows its stored bits. The entry is 78 bits: sums are stored as the
real sum in bits [38:0] and the imaginary sum in bits [77:39], and error power
in bits [47:0] with zeros above. Pair 0 of the sums view is bits [38:0]
sign-extended and pair 1 is bits [77:39] sign-extended, and pair 0 of the
error power view is bits [47:0]. For example, an error power of 2^39 + 5 reads
as the sums (5, 1), and the sums (-1, 1) read as the error power 2^40 - 1.

A correlation entry is two words and uses the same snapshot and staging
registers. Word 0 holds bits [31:0] of the 48-bit value, and word 1 holds bits
[47:32] sign-extended to 32 bits. Writing word 1 writes the entry as
{word 1 [15:0], staging}. Entry e is word e of the line's correlation memory:
ryy(m) at entry m, rxx(m) at entry 32 + m and c(m) at entry 160 + m. For
example, ryy(0) of line 1 is read at 0x41000 and then 0x41004, and c(0) at
0x41500 and then 0x41504. Entries 350 and up return PSLVERR. Reads are
allowed during a job. Until the start's clear reaches a word, which happens
before the first pass ends, the word reads its value from before the start,
and after that zero or a whole pass sum.

Line registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE, [1] ADAPT, [2] TRACK
   * - 0x004
     - ``CMD``
     - WO
     - 0
     - [0] SOFT_RESET, [1] SLIP, [2] STUFF, [3] BANK_SWITCH, [4] REF_SEND,
       [5] TRAIN_START, [6] EPOWER_START
   * - 0x008
     - ``FRAME``
     - RW
     - log2 N_max
     - [4:0] LOG2N, [26:16] CE
   * - 0x00C
     - ``OFFSET``
     - WO
     - 0
     - [14:0] one-time extra discard
   * - 0x010
     - ``TEQ``
     - RW
     - 0
     - [4:0] SHIFT
   * - 0x014
     - ``SLOPE``
     - RW
     - 0
     - [31:0] rotor slope used while TRACK is clear
   * - 0x018
     - ``VCXO``
     - RW
     - 0
     - [15:0] VCXO word used while TRACK is clear
   * - 0x01C
     - ``LOAD_SWAP``
     - RW
     - 0
     - [15:0] target sequence number, a write arms the swap
   * - 0x020
     - ``STATUS``
     - RO
     - 0
     - see below
   * - 0x024
     - ``SEQ``
     - RO
     - 0
     - [15:0] sequence number of the current period, [31:16] reference count
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - see `Interrupts`_
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x040
     - ``DROP_COUNT``
     - RO
     - 0
     - symbols dropped by the buffer
   * - 0x044
     - ``SENT_COUNT``
     - RO
     - 0
     - data symbols sent to the FFT engine
   * - 0x048
     - ``STUFF_REFUSED_COUNT``
     - RO
     - 0
     - stuffs refused for lack of discarded samples
   * - 0x050
     - ``COR_CFG0``
     - RW
     - 0x0001_0108
     - [5:0] TAPS (L, 8 to 32), [15:8] WINDOW (Nb, 1 to 128), [21:16]
       DELAYS (D, 1 to 32)
   * - 0x054
     - ``COR_CFG1``
     - RW
     - 0
     - [9:0] DELAY0, [19:16] PERIODS_LOG2 (K, 2^K periods per pass),
       [27:24] SHIFT (rounding shift of every product)
   * - 0x058
     - ``COR_CMD``
     - WO
     - 0
     - [0] START
   * - 0x05C
     - ``COR_STATUS``
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] SATURATED
   * - 0x060
     - ``FEQ_ADAPT``
     - RW
     - 0
     - [3:0] STEP, LMS step 2^-(STEP + 4)
   * - 0x064
     - ``FEQ_EPOWER``
     - RW
     - 0
     - [3:0] LOG2_SYMBOLS, error power window of 2^E symbols
   * - 0x068
     - ``FEQ_TRAIN``
     - RW
     - 0
     - [2:0] LOG2_SYMBOLS, average of 2^A symbols, [11:8] EPOCH
   * - 0x06C
     - ``FEQ_SCALE``
     - RW
     - 0
     - [15:0] MANTISSA M, [21:16] EXPONENT F (two's complement), scale
       M x 2^(F - 16)
   * - 0x070
     - ``FEQ_TRAIN_STATUS``
     - RO
     - 0
     - [15:0] ZERO_COUNT, [23:16] SYMBOLS
   * - 0x080
     - ``SLV_CFG0``
     - RW
     - 0x0001_0108
     - [5:0] TAPS (L, 8 to 32), [15:8] WINDOW (Nb, 1 to 128), [21:16]
       DELAYS (D, 1 to 32)
   * - 0x084
     - ``SLV_CFG1``
     - RW
     - 0x0018_0000
     - [9:0] DELAY0, [21:16] ITERATIONS (I, 1 to 63)
   * - 0x088
     - ``SLV_EXP0``
     - RW
     - 0
     - [5:0] COR_EXP (Ey), [13:8] RXX_EXP (Ex)
   * - 0x08C
     - ``SLV_EXP1``
     - RW
     - 0x0014_100C
     - [5:0] LOAD_EXP (El), [13:8] SHIFT_EXP (Es), [21:16] PIVOT_EXP (T)
   * - 0x090
     - ``SLV_CMD``
     - WO
     - 0
     - [0] START
   * - 0x094
     - ``SLV_STATUS``
     - RO
     - 0
     - [0] BUSY, [1] DONE, [3:2] RESULT, [4] REFUSED
   * - 0x098
     - ``SLV_DELAY``
     - RO
     - 0
     - [9:0] DELAY, [20:16] DELAY_INDEX
   * - 0x09C
     - ``SLV_MSE``
     - RO
     - 0
     - [31:0] binary32 MSE of the chosen delay
   * - 0x0A0
     - ``SLV_FAILED``
     - RO
     - 0
     - [31:0] bit t set if delay t failed
   * - 0x0A4
     - ``SLV_RESIDUAL``
     - RO
     - 0
     - [31:0] binary32 relative residual of the chosen delay
   * - 0x0A8
     - ``SLV_SCALE``
     - RO
     - 0
     - [31:0] tap scale s, sign-extended from 9 bits
   * - 0x0B0
     - ``TSEQ_CFG``
     - RW
     - 0
     - [14:0] ADJUST, added to the chosen delay to give the offset
   * - 0x0B4
     - ``TSEQ_CMD``
     - WO
     - 0
     - [0] START, [6:4] FIRST step, [10:8] LAST step
   * - 0x0B8
     - ``TSEQ_STATUS``
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] FAILED, [6:4] STEP, [15:8] RESTARTS
   * - 0x0BC
     - ``TSEQ_DATA``
     - RW
     - log2 N_max
     - [4:0] LOG2N, [26:16] CE, [28] SWAP, [29] ADAPT, the data mode of the
       DATA step
   * - 0x0C0
     - ``TSEQ_IRQ_STATUS``
     - W1C
     - 0
     - [6:0] STEP_DONE, [14:8] STEP_FAILED, bit s - 1 and 8 + s - 1 for step
       s, see `Interrupts`_
   * - 0x0C4
     - ``TSEQ_IRQ_ENABLE``
     - RW
     - 0
     - same bits as TSEQ_IRQ_STATUS

``FRAME`` accepts LOG2N from 9 to the build's largest and CE from 0 to 1,280,
and refuses other values. ``COR_CFG0`` refuses a field out of its range.
``FEQ_TRAIN`` and ``FEQ_SCALE`` are refused while TRAIN_BUSY, ``FEQ_EPOWER``
while EPOWER_BUSY, ``COR_CFG0`` and ``COR_CFG1`` while
``COR_STATUS.BUSY``, and ``VCXO`` while ``CTRL.TRACK`` is set.
``TSEQ_DATA`` refuses LOG2N and CE values that ``FRAME`` refuses.
``SLV_CFG0`` refuses a field out of its range and ``SLV_CFG1`` an
ITERATIONS of 0. The solver and sequencer registers are described under
`TEQ training`_. ``FEQ_TRAIN_STATUS`` counts the averaged data symbols that
the FEQ has started (SYMBOLS) and the tones zeroed by the reference symbol
(ZERO_COUNT), and both are cleared by ``CMD.TRAIN_START``. In ``COR_STATUS``, BUSY is set from an
accepted start until the job ends, DONE is set when a job ends and cleared by
the next start, and SATURATED is set by any clamp and cleared by the next
start. Counters are 32 bits, saturate, and are cleared only by global
reset.

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ACTIVE_BANK
     - TEQ bank in use by the timing stage
   * - 1
     - BANK_PENDING
     - a bank switch is requested or has not yet passed the TEQ. It clears
       at most 64 cycles after the first sample of the switched period is
       accepted at the AFE port
   * - 2
     - SLIP_PENDING
     - a slip waits for the next period start
   * - 3
     - STUFF_PENDING
     - a stuff waits for the next period start
   * - 4
     - OFFSET_PENDING
     - an offset waits for the next period start
   * - 5
     - FRAME_PENDING
     - ``FRAME`` differs from the frame in use
   * - 6
     - REF_PENDING
     - a reference symbol waits or is being sent
   * - 7
     - LOAD_ARMED
     - a loading swap is armed
   * - 8
     - ACTIVE_LOAD_BANK
     - loading bank in use by the FEQ
   * - 9
     - TRAIN_BUSY
     - training started and not yet done
   * - 10
     - TRAIN_AVERAGED
     - every averaged sum is written and the line waits for its reference
       symbol
   * - 11
     - EPOWER_BUSY
     - an error power window is open
   * - 12
     - COEF_BUSY
     - the FEQ may still write the line's coefficients, see
       `Adaptation, error power and training`_
   * - [19:16]
     - GEN
     - generation
   * - [23:20]
     - EPOCH
     - TEQ epoch

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x474D4251
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [2:0] lines, [12:8] log2 N_max, [17:16] samples per AFE beat
   * - 0x008
     - ``SCRATCH``
     - RW
     - 0
     - [31:0] free for software
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - see `Interrupts`_
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - ``IRQ_LINES``
     - RO
     - 0
     - [3:0] line l has an enabled status bit set
   * - 0x020
     - ``DESC_SKIPPED_COUNT``
     - RO
     - 0
     - descriptors retired unmatched
   * - 0x024
     - ``SYM_UNMATCHED_COUNT``
     - RO
     - 0
     - returned symbols discarded
   * - 0x028
     - ``SYM_SHORT_COUNT``
     - RO
     - 0
     - returned symbols closed early
   * - 0x02C
     - ``SYM_LONG_COUNT``
     - RO
     - 0
     - returned symbols cut at N/2
   * - 0x030
     - ``REC_MISSING_COUNT``
     - RO
     - 0
     - data symbols without a timing record
   * - 0x034
     - ``AFE_OVERRUN_COUNT``
     - RO
     - 0
     - cycles with the AFE input FIFO full

Interrupts
~~~~~~~~~~

``irq`` is high while any status bit is set together with its enable bit, in
any line (``IRQ_STATUS`` and ``TSEQ_IRQ_STATUS``) or in the global register.
``IRQ_LINES`` bit l is set while line l has such a bit in either of its two
status registers. A status bit is set by its event and
cleared by writing 1 to it. If an event and the clearing write meet in one
cycle, the bit stays set. Every event that a unit reports to control has a
bit below, except a data symbol sent to the FFT engine, which is part of
normal operation and is counted in ``SENT_COUNT`` instead.

.. list-table:: Line ``IRQ_STATUS``
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - SYM_DROP
     - a symbol was dropped or abandoned
   * - 1
     - STUFF_REFUSED
     - a stuff was refused
   * - 2
     - BANK_SWITCHED
     - a TEQ bank switch took effect
   * - 3
     - LOAD_SWAPPED
     - a loading swap took effect
   * - 4
     - FRAME_APPLIED
     - a new ``FRAME`` took effect
   * - 5
     - OFFSET_APPLIED
     - an offset took effect
   * - 6
     - REF_SENT
     - a reference symbol was sent
   * - 7
     - TRAIN_DONE
     - the reference symbol's coefficients are written
   * - 8
     - EPOWER_DONE
     - an error power window is complete
   * - 9
     - COR_DONE
     - a correlation job ended with its last sum in the table
   * - 10
     - LOCK
     - the pilot tracker declared lock
   * - 11
     - LOCK_LOST
     - the pilot tracker dropped lock
   * - 12
     - SLV_DONE
     - a solver job ended with RESULT = OK and its taps committed
   * - 13
     - SLV_FAILED
     - a solver job ended with RESULT = COND or ALL_FAILED, or was refused
   * - 14
     - TSEQ_DONE
     - a training sequence switched the bank and offset and ended
   * - 15
     - TSEQ_FAILED
     - a training sequence stopped at a failed step

.. list-table:: Line ``TSEQ_IRQ_STATUS``
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - s - 1 (0 to 6)
     - STEP_DONE of step s
     - step s of a training sequence ended and the next step or the end
       followed
   * - 8 + s - 1 (8 to 14)
     - STEP_FAILED of step s
     - step s of a training sequence failed, see `Training sequencer`_

For example, a sequence run with FIRST = 1 and LAST = 7 that succeeds sets
``TSEQ_IRQ_STATUS`` to 0x007F and raises ``TSEQ_DONE``. One that saturates
during correlation sets 0x0201 and raises ``TSEQ_FAILED``.

.. list-table:: Global ``IRQ_STATUS``
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - AFE_OVERRUN
     - the AFE input FIFO was full
   * - 1
     - DESC_SKIPPED
     - a descriptor was retired unmatched
   * - 2
     - SYM_UNMATCHED
     - a returned symbol matched no descriptor
   * - 3
     - SYM_SHORT
     - a returned symbol ended early
   * - 4
     - SYM_LONG
     - a returned symbol ran past N/2 tones
   * - 5
     - REC_MISSING
     - a data symbol had no timing record

Meeting requests
----------------

Where two requests meet on one register, table or line, the outcome is as
follows.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``CMD.SLIP`` or ``CMD.STUFF`` while one is pending, or both in one write
     - refused with PSLVERR, pending request kept
   * - ``CMD.SLIP`` or ``CMD.STUFF`` while ``CTRL.TRACK`` is set
     - refused with PSLVERR
   * - ``VCXO`` write while ``CTRL.TRACK`` is set
     - refused with PSLVERR, register and ``vcxo_word`` unchanged
   * - Tracker request while a slip or stuff of the line is pending, while
       ``COR_STATUS.BUSY``, or in the cycle a soft reset of the line is
       accepted
     - dropped without a status bit, and the tracker forgets it one period
       after it should have applied (see `Pilot tracking`_)
   * - Tracker request made by the update of the symbol whose last kept sample
       ends the last pass of a correlation job
     - either carried out or dropped, because ``COR_STATUS.BUSY`` can clear
       before or after the request
   * - Tracker request in the cycle of an accepted ``CMD`` write without
       SOFT_RESET, or of an accepted ``OFFSET`` write
     - both are carried out, as if written together
   * - ``PILOT0`` or ``PILOT1`` write while the line tracks
     - accepted, and the tracker's loop restarts
   * - ``CTRL.TRACK`` cleared with a tracker request pending
     - the request still applies at the next period start
   * - ``CMD.SLIP``, ``CMD.STUFF``, ``OFFSET`` or ``FRAME`` write while
       ``COR_STATUS.BUSY``
     - refused with PSLVERR
   * - ``COR_CFG0`` or ``COR_CFG1`` write while ``COR_STATUS.BUSY``
     - refused with PSLVERR
   * - ``COR_CMD`` write while the line's solver job is in flight or its
       training sequence runs
     - refused with PSLVERR
   * - ``SLV_CMD.START`` while ``SLV_STATUS.BUSY``, ``TSEQ_STATUS.BUSY``,
       BANK_PENDING or ``COR_STATUS.BUSY``
     - refused with PSLVERR, the job in flight is kept
   * - ``TSEQ_CMD.START`` while ``TSEQ_STATUS.BUSY``, ``SLV_STATUS.BUSY``,
       BANK_PENDING, OFFSET_PENDING or ``COR_STATUS.BUSY``, with
       ``CTRL.ENABLE`` clear, with FIRST > LAST, or in a state that the
       range's own rows of `Starting and ranges`_ refuse
     - refused with PSLVERR
   * - ``SLV_CFG0`` to ``SLV_EXP1`` or ``TSEQ_CFG`` write while
       ``SLV_STATUS.BUSY`` or ``TSEQ_STATUS.BUSY``
     - refused with PSLVERR
   * - ``TSEQ_DATA`` write while ``TSEQ_STATUS.BUSY``
     - refused with PSLVERR
   * - ``FRAME``, ``LOAD_SWAP`` or ``FEQ_TRAIN`` write, or ``CMD`` with
       TRAIN_START, EPOWER_START or REF_SEND, while the line's training
       sequence runs with LAST at AVERAGE or later
     - refused with PSLVERR
   * - ``CTRL`` write that clears ENABLE while the line's training sequence
       runs
     - accepted, and the sequence fails at its current step on the edge that
       completes the write, also if the step would have ended in that cycle.
       Nothing the sequence requested before is withdrawn
   * - ``CTRL`` write in the cycle in which the DATA step sets ADAPT
     - the written value is stored with ADAPT set
   * - Soft reset while the line's training sequence runs
     - the sequence ends at once without an event, see `Special cases per
       step`_
   * - ``CMD.BANK_SWITCH`` while the line's solver job is in flight or its
       training sequence runs
     - refused with PSLVERR
   * - ``OFFSET`` write while the line's training sequence runs
     - refused with PSLVERR
   * - TEQ bank write to the inactive bank while the line's solver job is in
       flight or its training sequence runs
     - refused with PSLVERR
   * - Soft reset while the line's solver job is queued or running
     - the job ends later with RESULT = ABORTED and no interrupt, and no tap
       of it reaches a bank. A job that ends in the cycle in which the soft
       reset is accepted has already committed and ends normally
   * - Solver jobs of several lines started in one cycle by their sequencers
     - offered in line order, lowest first, and run in that order
   * - ``COR_CMD.START`` while ``COR_STATUS.BUSY``
     - the job restarts from its first pass and clears the line's words again
   * - Slip, stuff, offset or frame change taking effect during a pass
     - the pass restarts, and the job ends later
   * - Correlation table write (either word) while ``COR_STATUS.BUSY``,
       while the line's solver job is in flight or while its training
       sequence runs
     - refused with PSLVERR, staging register unchanged
   * - Correlation table read during a job
     - allowed, and the word reads as given under `Two-word entries`_
   * - ``CMD.BANK_SWITCH`` while BANK_PENDING
     - refused with PSLVERR
   * - ``OFFSET`` write while OFFSET_PENDING
     - refused with PSLVERR
   * - ``CMD.REF_SEND`` while REF_PENDING
     - refused with PSLVERR
   * - ``LOAD_SWAP`` write while LOAD_ARMED
     - refused with PSLVERR
   * - ``FRAME`` written twice before a period start
     - the later value is used
   * - Frame change, offset, slip or stuff, and bank switch all due at one
       period start
     - all apply at that start, in the order of `Symbol timing`_. The period
       has the new N, D is formed from the new CE, and a stuff is refused if
       the new CE plus the offset is 0
   * - Loading swap armed when a frame change applies
     - the swap applies at the first data symbol at or after its target, with
       whatever frame that symbol has
   * - ``PILOT0`` or ``PILOT1`` write and a frame change or soft reset of a
       tracking line close together
     - both restart the loop. The pilot write does so at once and arms the
       loop, and the frame change or soft reset restarts it after the update
       of the symbol before it, so the loop runs from the later of the two
       restarts
   * - Write to a tracker loop register (gains, gear lengths, lock and loss
       rules) while the line tracks
     - accepted. Each field takes effect at its next use, so the update in
       work may use old values of some fields and new values of others, and
       the next update uses the new values only
   * - Slip and bank switch in one period
     - both apply, all N kept samples use the new bank
   * - Stuff in a period with D = 0
     - refused, STUFF_REFUSED raised, ``ev_stuff_refused`` in the tags
   * - TEQ bank write to the active bank of an enabled line
     - refused with PSLVERR
   * - TEQ bank write to either bank while BANK_PENDING
     - refused with PSLVERR
   * - TEQ bank write to either bank of a line whose ``CTRL.ENABLE`` is
       clear while samples of the line are still in the TEQ
     - held with ``pready`` low until the last of those samples has left the
       TEQ, then carried out. The write completes at most 40 cycles after its
       setup phase and is never refused for this reason. Reads are not held
   * - Loading write to the active bank of an enabled line
     - refused with PSLVERR
   * - Loading write to the inactive bank while LOAD_ARMED
     - refused with PSLVERR
   * - FEQ coefficient write (either word) while ``CTRL.ADAPT`` or COEF_BUSY
       is set
     - refused with PSLVERR, staging register unchanged
   * - FEQ accumulator write
     - refused with PSLVERR
   * - ``CMD.TRAIN_START`` while TRAIN_BUSY or EPOWER_BUSY, or with
       EPOWER_START in one write
     - refused with PSLVERR
   * - ``CMD.EPOWER_START`` while EPOWER_BUSY or TRAIN_BUSY
     - refused with PSLVERR
   * - Soft reset during training or an error power window
     - both end without an event. A symbol of the line that the FEQ has
       started is processed to its end as it started, so its later tones
       still add their sums or error power, adapt, or set their initial
       coefficients (zeroed ones counted in ZERO_COUNT), and COEF_BUSY stays
       set until its last coefficient write. See `Soft reset`_ for which
       symbols have started
   * - Soft reset during a correlation job
     - the job ends without ``COR_DONE``, the words keep what they held
   * - ADAPT cleared in the middle of a symbol
     - the symbol adapts to its end, and COEF_BUSY stays set until its last
       write
   * - FEQ accumulator read during accumulation
     - either order per tone, the pair is read whole
   * - Reference window write while REF_PENDING
     - refused with PSLVERR
   * - APB table access against the unit's own use of the RAM
     - the unit inserts one bubble, the access completes within 20 cycles,
       and the datapath result is as if the access happened between two of
       its own accesses
   * - FEQ coefficient read while the FEQ reads the same tone
     - either order, both see a whole entry
   * - Status event and W1C write to the same bit in one cycle
     - bit stays set
   * - ``CMD.SOFT_RESET`` with other command bits
     - soft reset only
   * - Soft reset while the line's symbol is being sent
     - the symbol is sent to its end with the old generation, then discarded
       by the FEQ
   * - Soft reset and AFE beat of the line in one cycle
     - the timing stage counts the beat in the new generation
   * - ``CTRL.ENABLE`` cleared mid-symbol
     - the open symbol is abandoned when the line is next enabled or
       soft-reset

Internal interfaces
-------------------

The core wires the units as below. All signals are synchronous to ``clk``.
Pulses last one cycle. ``l`` is a line index and arrays are indexed by line.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``afe_tim_valid``, ``afe_tim_line``, ``afe_tim_sample``
     - input FIFO ``gmb_afe_fifo``
     - timing ``gmb_frm_timing``
     - 1, 2, 2 x 16
     - one beat per cycle at most, popped when ``tim_afe_ready`` is high
   * - ``tim_teq_valid``, ``tim_teq_beat``, ``teq_tim_ready``
     - timing
     - TEQ ``gmb_teq``, correlator
     - 1, ``gmb_in_beat_t``, 1
     - tagged beat of an enabled line, paced by the TEQ's ready
   * - ``teq_buf_valid``, ``teq_buf_beat``
     - TEQ
     - buffer ``gmb_frm_buffer``, tracker ``gmb_trk``
     - 1, ``gmb_teq_beat_t``
     - filtered beat, same tags
   * - ``teq_ctl_bank_done``
     - TEQ
     - control
     - per line
     - the first sample of a period with a bank switch left the TEQ
   * - ``teq_ctl_line_busy``
     - TEQ
     - control
     - per line
     - a sample of the line is in the TEQ (set for the TEQ's latency after
       each beat of the line)
   * - ``buf_feq_desc_valid``, ``buf_feq_desc``, ``feq_buf_desc_ready``
     - buffer
     - FEQ ``gmb_feq``
     - 1, ``gmb_desc_t``, 1
     - descriptor push at the start of each symbol
   * - ``buf_ctl_commit_valid``, ``buf_ctl_commit_line``, ``buf_ctl_commit_tag``
     - buffer
     - control
     - 1, 2, ``gmb_sym_tag_t``
     - a data symbol was committed
   * - ``buf_ctl_ref_pending``, ``buf_ctl_ref_count``
     - buffer
     - control
     - per line, 1 and 16
     - reference symbol pending or being sent, and the line's reference count
   * - ``rec_feq_valid``, ``rec_feq_rec``
     - control
     - FEQ
     - 1, ``gmb_timing_rec_t``
     - timing record write
   * - ``ctl_line_cfg``
     - control
     - all units
     - ``gmb_line_cfg_t`` per line
     - register values
   * - ``ctl_line_cmd``
     - control
     - timing, buffer, TEQ, FEQ
     - ``gmb_line_cmd_t`` per line
     - command pulses, refused ones never appear
   * - ``tim_ctl_status``
     - timing
     - control, buffer, TEQ, FEQ, tracker
     - ``gmb_frm_status_t`` per line
     - pending flags, frame size in use, generation, epoch, sequence
   * - ``tim_ctl_event``, ``buf_ctl_event``
     - timing, buffer
     - control
     - ``gmb_frm_event_t`` per line
     - event pulses, each unit drives its own fields and zero in the others
   * - ``feq_ctl_event``
     - FEQ
     - control
     - ``gmb_feq_event_t``
     - framing event pulses
   * - ``feq_ctl_load_swapped``, ``feq_ctl_load_bank``, ``feq_ctl_load_armed``
     - FEQ
     - control
     - per line
     - loading swap status
   * - ``ctl_feq_cfg``
     - control
     - FEQ
     - ``gmb_feq_line_cfg_t`` per line
     - ``FEQ_ADAPT``, ``FEQ_EPOWER``, ``FEQ_TRAIN`` and ``FEQ_SCALE`` fields
   * - ``ctl_feq_cmd``
     - control
     - FEQ
     - ``gmb_feq_line_cmd_t`` per line
     - TRAIN_START and EPOWER_START pulses, refused ones never appear
   * - ``feq_ctl_status``
     - FEQ
     - control
     - ``gmb_feq_line_status_t`` per line
     - TRAIN_BUSY, TRAIN_AVERAGED, EPOWER_BUSY, COEF_BUSY, ZERO_COUNT and
       SYMBOLS
   * - ``feq_ctl_line_event``
     - FEQ
     - control
     - ``gmb_feq_line_event_t`` per line
     - TRAIN_DONE and EPOWER_DONE pulses
   * - ``ctl_cor_cfg``
     - control
     - correlator ``gmb_cor``
     - ``gmb_cor_cfg_t`` per line
     - ``COR_CFG0`` and ``COR_CFG1`` fields
   * - ``ctl_cor_start``
     - control
     - correlator
     - per line
     - start pulse, refused ones never appear
   * - ``cor_ctl_busy``, ``cor_ctl_done``, ``cor_ctl_saturated``
     - correlator
     - control
     - per line
     - job running (the hold on timing changes), done pulse, sticky
       saturation
   * - ``cor_ref_rd_valid``, ``cor_ref_rd_line``, ``cor_ref_rd_word``
     - correlator
     - buffer
     - 1, 2, log2 N_max - 1
     - reference read, word index in the line's window
   * - ``ref_cor_rd_data``
     - buffer
     - correlator
     - 32
     - the word, exactly two cycles after the request, which goes ahead of a
       table access and of the framer's own reference reads
   * - ``slv_cor_rd_valid``, ``slv_cor_rd_line``, ``slv_cor_rd_addr``
     - solver ``gmb_slv``
     - correlator
     - 1, 2, 9
     - correlation word read
   * - ``cor_slv_rd_data``
     - correlator
     - solver
     - 48
     - the word, exactly two cycles after the request
   * - ``ctl_slv_job_valid``, ``ctl_slv_job``, ``slv_ctl_job_ready``
     - control
     - solver
     - 1, ``gmb_slv_job_t``, 1
     - job offer, held until ready, lowest line first
   * - ``slv_ctl_job_refused``
     - solver
     - control
     - 1
     - the job taken in this cycle was refused
   * - ``ctl_slv_abort``
     - control
     - solver
     - 4
     - bit l is line l's ``soft_reset`` pulse
   * - ``slv_ctl_done``, ``slv_ctl_result``
     - solver
     - control
     - 1, ``gmb_slv_result_t``
     - end of a job and its result
   * - ``slv_teq_tap_valid``, ``slv_teq_tap_line``, ``slv_teq_tap_index``,
       ``slv_teq_tap_value``
     - solver
     - TEQ
     - 1, 2, 5, 18
     - one tap into the TEQ's staging copy
   * - ``slv_teq_commit``, ``slv_teq_commit_line``, ``slv_teq_commit_gen``
     - solver
     - TEQ
     - 1, 2, 4
     - copy the staging taps into the line's inactive bank, taken only if
       the generation is the line's and the line has no ``soft_reset`` pulse
       in the same cycle
   * - ``afe_ctl_overrun``
     - input FIFO
     - control
     - 1
     - the input FIFO is full this cycle
   * - ``trk_ctl_slip``, ``trk_ctl_stuff``
     - tracker
     - control
     - per line
     - request pulses, never both in one cycle
   * - ``trk_ctl_slope``
     - tracker
     - control
     - 32 per line
     - rotor slope, zero while the loop is idle or waits for its start symbol
   * - ``trk_ctl_vcxo_word``, ``trk_ctl_vcxo_update``
     - tracker
     - control
     - 16 and 1 per line
     - VCXO word and a strobe on every measured symbol
   * - ``trk_ctl_lock``, ``trk_ctl_lock_lost``
     - tracker
     - control
     - per line
     - lock event pulses
   * - ``trk_ctl_lock_seq``
     - tracker
     - control
     - 16 per line
     - sequence number of the symbol that declared lock, valid with
       ``trk_ctl_lock``
   * - ``ctl_X_tbl_valid``, ``ctl_tbl_req``
     - control
     - owner of table X
     - 1, ``gmb_tbl_req_t``
     - table access, held until acknowledged
   * - ``X_ctl_tbl_ack``, ``X_ctl_tbl_rsp``
     - owner of table X
     - control
     - 1, ``gmb_tbl_rsp_t``
     - one-cycle acknowledge with read data

In the line card the second sample slot of a beat is unused and its tag has
``keep`` low. The tracker gets the TEQ beats with ``keep``, ``first_kept`` and
``last_kept`` cleared for every line that does not have both ``CTRL.ENABLE``
and ``CTRL.TRACK`` set, so its Goertzel engine only works for lines that
track. The generation in ``tim_ctl_status`` steps on the clock edge
after the ``soft_reset`` pulse.

The tables and their owners are: ``teq`` (TEQ, entry = 32 bank + tap, data
[17:0]), ``ref`` (buffer, entry = word, data [31:0]), ``fcoef`` (FEQ, entry =
tone, data [63:0] as word 1 and word 0), ``fload`` (FEQ, entry =
bank x N_max/16 + word, data [31:0]), ``fgain`` (FEQ, entry = b, data
[17:0]), ``facc`` (FEQ, entry = 2 x tone + pair, data [63:0], read-only),
``cor`` (correlator, entry = word, data [47:0] sign-extended to 64 bits) and
``trk`` (tracker, entry = word, data [31:0]). The types that cross unit
boundaries, the FEQ and correlator ones among them, are in ``gmb_pkg``. A unit
acknowledges within 16 cycles. Control decides every refusal before it
forwards an access, so units see only accesses they must serve. The one
exception is the tracker, which answers a refused access with ``err`` set in
its response, and control passes that on as PSLVERR.
