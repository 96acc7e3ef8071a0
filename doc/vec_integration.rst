Gambrel-VX integration bench
============================

The integration bench runs the line-card build of the equalizer (``gmb_eq_lc``)
with the upstream canceller of Gambrel-VX (``gmb_vec``) between its FFT engine
and its FEQ, as a line card would use them. The equalizer's framer sends each
symbol on ``m_fft`` to the FFT engine model, the returned tones go to
``s_us`` of the canceller, and ``m_us`` feeds ``s_fft`` of the equalizer. The
canceller's downstream and report ports stay idle.

.. code-block:: none

   AFE model -> gmb_eq_lc.m_fft -> FFT engine model -> crosstalk -> gmb_vec.s_us
                                                                       |
   demapper  <- gmb_eq_lc.m_dmp <- gmb_eq_lc.s_fft <------------ gmb_vec.m_us

The bench reuses both testbenches whole. The equalizer's environment drives
the AFE, APB, demapper and FFT engine and feeds its C model with every port
transfer, so every demapper beat is still compared bit for bit with the
equalizer's model, now on the canceller's output. The vectoring environment
runs its monitor, APB master and scoreboard on the canceller's pins, so every
upstream output symbol is compared with the vectoring model. The only new
parts are the crosstalk stage, the error-power meter and the descriptor
watch, in ``dv/vec/int/``.

Crosstalk
---------

Four lines run at N = 8,192 with CE = 0 on the equalizer channel's flat loop
(loop 0) at 45 dB SNR, with 4 bits on tones 1 to 4,094 and the FEQ
coefficients of the channel. On its way to ``s_us`` every returned tone k of
line i and sequence number s gets the far-end crosstalk of the other lines of
the same symbol time:

.. code-block:: none

   y_i(k) += sum over j != i of F_ij(k) G_j(k) X_j(s, k)

where X_j(s, k) is the point that line j's transmitter sent on tone k of its
symbol s, G_j(k) is line j's channel gain through its TEQ (taken from the
channel's FEQ coefficient), and F_ij(k) = H_ij(k) / H_jj(k) is the coupling of
the vectoring binder at -30 dB. The binder's FEXT grows in proportion to the
frequency, so the top tones take the most crosstalk. Because all four lines
start within a few hundred cycles of each other and keep one rate, symbol s
of every line belongs to the same set, and every ``SET_OFFSET`` is 0.

The stage needs no buffering, since the transmitters' points are known
before the FFT engine returns a symbol. It adds nothing to the latency
between the framer and the FEQ, so the descriptor budget we measure is the
canceller's own.

Canceller set-up
----------------

The upstream direction runs with ``LOG2N`` = 13, the whole band (tones 0 to
4,095), ``SYNC_PERIOD`` = 0 (no sync sets, so no adaptation runs) and a set
time-out of two symbols. It is cleared with ``CLEAR_ALL`` and every line is
vectored before the lines start, so every symbol passes through a set, first
with zero coefficients. The coefficients are then loaded through the
``COEF_ADDR``/``COEF_DATA`` window as the binder's double-precision
first-order zero forcing, C_ij = -H_ij / H_jj, rounded to Q2.14. A load of all
12 terms on 4,096 tones takes 98,304 APB writes.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - How it is judged
   * - Equalizer output
     - every demapper beat against the equalizer's C model
   * - Canceller output
     - every ``m_us`` symbol against the vectoring C model
   * - Every data symbol reaches the demapper
     - data symbols on ``m_fft`` equal demapper symbols per line, and
       ``SYM_DROP`` counts stay 0
   * - No descriptor is skipped
     - ``DESC_SKIPPED_COUNT``, ``REC_MISSING_COUNT`` and
       ``SYM_UNMATCHED_COUNT`` read 0
   * - The framer never waits for a descriptor slot
     - the symbols started on ``m_fft`` whose first tone has not reached
       ``s_fft`` stay below the FEQ's 8 descriptors in steady state
   * - Canceller counters
     - ``MISSING``, ``LATE``, ``SIZE`` and ``SAT`` of the vectored lines read 0
   * - SNR gain
     - within 1 dB of the gain that the crosstalk tables give

The descriptor check works from the ports alone. A descriptor is pushed when
a symbol starts on ``m_fft`` and retired when a returned symbol's first tone
matches it, so the framer can only wait for a slot while eight symbols are
between those two points.

The SNR gain of a line is the demapper's slicer error power over three
symbols with zero coefficients, divided by the same over three symbols after
the load. Only loaded tones count, and a window starts two symbols after the
newest symbol on ``m_fft``, so no set that opened before the change is
measured. The expected gain comes from the same tables the crosstalk stage
uses: for each tone the residual coupling of the product of the binder's
zero-forcing solution and the coupling matrix, plus the channel's noise. It
takes the solution in double precision rather than the words we loaded, so a
wrong word or address in the load shows as a gain off the prediction (a load
with the sign of every real part flipped fails this check).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs
   * - ``vec_int_fext``
     - four vectored lines at N = 8,192 with crosstalk, error power without
       and with the loaded coefficients, then every check
   * - ``vec_int_retrain_512``
     - four lines at N = 8,192 with the coefficients of lines 0 to 2 loaded.
       Line 3 leaves ``VEC_MASK``, is disabled and retrained at N = 512 and
       CE = 64 (new frame, TEQ bank, loading and FEQ coefficients) while the
       other three stay vectored. Its small symbols pass the canceller
       unchanged between the vectored sets. The error power of lines 0 to 2
       must stay at the tables' figure with the canceller, and every check
       holds

``vec_int_retrain_512_ce0`` is the same retraining with CE = 0 on the line at
N = 512.

Results
-------

``make vec-int`` runs the tests of ``dv/vec/int/int.mk``. Each takes two to
three minutes in the simulator (about 2.0 million cycles for the crosstalk
test and 1.2 million for a retraining). These are the figures of the
crosstalk test.

.. list-table::
   :header-rows: 1

   * - Seed
     - Figure
     - Line 0
     - Line 1
     - Line 2
     - Line 3
   * - 1
     - error power without coefficients (dB against the signal)
     - -28.73
     - -34.93
     - -33.30
     - -30.40
   * - 1
     - error power with coefficients (dB)
     - -44.82
     - -44.96
     - -44.90
     - -44.82
   * - 1
     - SNR gain (dB)
     - 16.10
     - 10.03
     - 11.60
     - 14.42
   * - 1
     - SNR gain from the tables (dB)
     - 16.15
     - 10.05
     - 11.61
     - 14.45
   * - 2
     - SNR gain (dB)
     - 14.13
     - 15.55
     - 15.83
     - 12.31

The gain differs between lines and seeds because the binder draws each
coupling between 0.5 and 1.5 times the -30 dB level. With the coefficients
every line lands at the 45 dB noise of its channel, and the residual
crosstalk, second order in the coupling, is far below it.

.. list-table::
   :header-rows: 1

   * - Test
     - Descriptors in flight, steady-state peak (of 8)
     - Error power of lines 0 to 2 beside the retraining (dB)
   * - ``vec_int_fext``
     - 4
     -
   * - ``vec_int_retrain_512``
     - 7
     - -44.96, -44.89, -44.98 (seed 1)
   * - ``vec_int_retrain_512_ce0``
     - 8 (fails)
     - -44.84, -44.82, -44.85 (seed 2)

Four vectored lines at N = 8,192 keep at most four descriptors in flight. A
set leaves at one tone every two cycles, 32,768 cycles for four members,
well within the symbol time of 90,112 cycles. The retraining shows the tight
case. The line at N = 512 sends a symbol every 6,336 cycles at CE = 64, and
its symbols wait in the canceller's order behind the set being sent (24,576
cycles for three members), so up to four of them are in flight beside the
three members. At CE = 0 (5,632 cycles a symbol) all eight descriptors are in
use, and the framer cannot start the next symbol until the canceller lets one
through. No symbol was dropped or skipped in that run, but the budget does not
fit, so ``vec_int_retrain_512_ce0`` fails. A line card that retrains a line
at N = 512 beside vectored lines at N = 8,192 needs a deeper descriptor FIFO,
or the retraining line must bypass the canceller's stream.

Known issues
------------

* ``vec_int_retrain_512_ce0`` fails as described above.
* With the random start state of seed 1 the canceller's coefficient store
  checker (``a_quiet_in_reset``) fails at the first clock edge, before the
  flops are seen reset, so the simulator exits with an error although the
  test prints its pass line. Seed 2 does not show it.

Decisions
---------

* The crosstalk is added to the FFT engine's output from the transmitted
  points and the channel gains, rather than in the time domain, so the
  canceller sees exactly the first-order coupling of the binder.
* The canceller's monitor starts at the second clock edge, as the
  equalizer's monitor judges outputs, because flops with a random start
  state are not yet seen reset at the first edge.
* Both designs are compiled from one file list, so the common wrappers are
  compiled once.
