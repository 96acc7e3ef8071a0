Gambrel-EQ test plan
====================

The top-level testbench drives a whole build of the block through its ports and
checks every output against the C reference model. It knows the block only from
the Gambrel-EQ interface specification. The testbench never predicts a data
value itself. It reports each transfer at the ports to the model and counts
what the model compared. Its own checks cover what the specification states at
the ports without any arithmetic: stream rules, reset behaviour, counters the
stimulus fixes, and refusals.

Testbench
---------

One testbench serves both builds. Without a define it builds the CPE, and with
``GMB_BUILD_LC`` it builds the line card. A test is chosen with ``+TEST=<name>``
and its seed with ``+SEED=<n>``. Without ``+SEED`` the seed comes from the
simulator's own seed. All bulk stimulus comes from one xorshift generator per
test, drawn from that seed.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - ``tb_top``
     - ``tb_top.sv``
     - clock at 388.608 MHz, power-on reset, the build's top, the watchdog
   * - pin interface
     - ``gmb_tb_if.sv``
     - every port of the core, sized for the largest build
   * - model imports
     - ``gmb_tb_model_pkg.sv``
     - DPI-C declarations of the reference model, channel, FFT engine, VCXO
       and register header look-up
   * - basics
     - ``gmb_tb_util_pkg.sv``
     - random generator, build description, error log, cover counters, and the
       register map read from the register header by name
   * - agents
     - ``gmb_tb_agents_pkg.sv``
     - APB master, AFE source, FFT engine, demapper sink and the port monitor
   * - environment
     - ``gmb_tb_env_pkg.sv``
     - line set-up, commands, drain and the end-of-test check
   * - tests
     - ``gmb_tb_tests_pkg.sv``
     - one class per test
   * - training tests
     - ``gmb_tb_train_tests_pkg.sv``
     - tests of FEQ training, adaptation, error power and the correlator

The monitor samples every port at the rising edge and calls the model in a
fixed order: AFE, APB, FFT out, FFT return, demapper. It also checks the
stream rules on both output streams (TVALID held and payload stable until the
transfer, TID and TUSER constant inside a symbol, tones in order from tone 0)
and that ``vcxo_update`` pulses whenever ``vcxo_word`` changes.

The AFE source keeps one beat queue per line. Each line's beat period comes
from the VCXO model, so a VCXO word written over APB, or a per-line offset in
ppm, changes the line's rate as the real sample clock would. Two beats of one
line are never put closer than 10 cycles, which is the contract the input FIFO
is sized for. The FFT engine collects whole symbols on ``m_fft``, transforms
them with the model's unitary DFT and returns the tones in order after a random
latency. It applies random backpressure, stalls of a set length, and one fault
per planned symbol on the return stream: a missing TLAST, an early TLAST,
extra tones, a wrong tag or a lost symbol. The demapper sink applies random
backpressure and stalls.

A line can also be fed by the model's periodic training source in place of
the channel. It sends one fixed 16-QAM symbol on tones 1 to N/2 - 2 with its
cyclic extension, over and over, through a short loop with optional noise.
The same symbol, as 16-bit samples, is what the tests write into the line's
reference window. A point P leaves the source as a tone of 1024 P, a power of
two, so an ``FEQ_SCALE`` of 2^-8 (M = 2^15, F = -7) gives coefficients of
1/H that land the received tones on the grid. After training the source
switches to random 16-QAM symbols, numbered like the channel's, so the
monitor can compare decisions with the transmitted points. It can also send
a constant value, which the correlator test uses to saturate a sum.

The source's SNR is set against full scale over a crest factor of 5, which
is 6 dB above the real power of its symbols, and the loop then shapes it per
tone. For a test that compares decisions, the source also reports how many
standard deviations of equalized noise separate a transmitted point from the
nearest decision boundary at its worst loaded tone. This figure takes the
noise of the training average into account, scaled by the largest data point
over the tone's own training point.

Timing rules of the stimulus
----------------------------

The specification leaves some outcomes to cycle timing inside the block. We
keep the stimulus away from those windows, so every outcome is fixed and the
model can check it.

* A command, an offset or a frame change is written while the line's AFE
  beats are held back. The hold lasts 40 cycles, longer than the 32 cycles a
  sample can wait in the input FIFO, so the request applies at the first
  period that starts after the write.
* For a ``SLOPE`` write we hold the line back for 300 cycles, so that no
  symbol of the line is being committed while the slope changes.
* A line is enabled with its beats held back, so its first period starts at a
  known sample. After a global reset the first period is sequence number 0,
  and the channel's symbol 0 starts with it. This is what lets the sizes test
  compare decisions with the transmitted points.
* Table writes under traffic go only where the datapath does not read: the
  inactive TEQ bank, the inactive loading bank and the reference window.
* ``CTRL.ADAPT``, ``FEQ_ADAPT`` and ``CMD.EPOWER_START`` are written at a
  quiescent point, so the first symbol they apply to is fixed. If ADAPT or
  STEP changes while traffic runs, the model stops predicting that line's
  coefficients. ``CMD.TRAIN_START`` may be written under traffic when every
  symbol in flight belongs to another TEQ epoch, because such symbols are not
  averaged either way.

The model handles the FEQ's own writes and the correlator's pass sums as
follows. The block writes a tone's coefficient or accumulator about 35
cycles after the model has seen the tone, and a correlation word a few
hundred cycles after the pass has ended. While traffic runs, a read of a
two-word entry may therefore return the value before the latest write or the
value after it, and the high word must come from the same value as the low
word. Status bits that the block sets after the model (TRAIN_AVERAGED, the
end of training, error power or a correlation job, SATURATED) are checked
only at quiescent points.

The block starts from a random state. At power-on a reset net can start at
its asserted value and then gets no falling edge, so in simulation its flops
clear only at the first clock edge. We therefore judge the outputs from the
second edge of the power-on reset onward. Every later reset is judged from its
first edge.

End of a test
-------------

A test ends by stopping the AFE, lifting every stall and waiting until no
stream has moved for 3,000 cycles. It then declares a quiescent point to the
model, reads every counter, ``STATUS`` and ``SEQ`` of each line and the global
counters over APB, and checks ``irq`` and ``IRQ_LINES`` against the status and
enable registers. ``gmb_m_final`` gets each line's ``DROP_COUNT``. The test
passes only if the model found no mismatch and no final error, the testbench
logged no error, and the model made at least the test's minimum number of
checks. It then prints ``GMB-RESULT PASS <test> checks=<n>``. Any failure
prints ``GMB-RESULT FAIL <test>`` with the first reason and ends with
``$fatal``. The watchdog ends a hung test the same way after 3,000,000 cycles
(``+MAX_CYCLES`` changes the limit).

Note that a bound checker in the design reports its own assertion failures,
which the testbench cannot count. Such a run exits nonzero even when the
result line says PASS, and the test list judges it failed.

Each test also prints its cover counters as ``GMB-COVER <name> <count>``
lines.

Tests
-----

The test list runs each test on both builds. Every test uses the maximum
contracted AFE rate (one beat per line per 11 cycles) at every N, which keeps
small-N tests short. The whole list of both builds takes about four minutes
on 8 cores.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - Cover points
     - Requirement or review case
   * - ``smoke``
     - One line at N = 512 and CE = 0 with a pass-through TEQ (tap 0 = 2^16,
       shift 16) and unity FEQ runs end to end, bit for bit. In the line card
       a disabled line receives beats, which are taken and discarded.
     - ``m_fft_data_log2n_9``, ``m_dmp_bits_4``
     - main path
   * - ``sizes``
     - Every N from 512 to the build's largest, CE of 0 and 1,280, a loaded
       TEQ and FEQ coefficients from the channel model. All line-card lines
       run at once with different N. Besides the bit-exact check, every
       decision of a CE = 1,280 line must equal the transmitted point at
       60 dB SNR.
     - ``m_fft_data_log2n_9`` to ``_14``, ``decision_against_transmitter``
     - FFT sizes 512 to 16,384 on the same logic
   * - ``noise``
     - The same run as ``sizes``. For each size the worst loaded tone's
       signal-to-implementation-noise ratio is printed as
       ``GMB-NOISE log2n=<L> worst_db=<x>`` and must be at least 60 dB.
     - as ``sizes``
     - implementation noise target
   * - ``noise_trained``
     - The noise target again with coefficients that the FEQ trained itself.
       At each size one line (in turn through the line card's lines) averages
       four periodic symbols through the loaded TEQ and a flat or six-tap loop
       at 60 dB, then gets its reference symbol. At least three random 16-QAM
       symbols run on the held coefficients, and as many again with
       ``CTRL.ADAPT`` and STEP 0. The double-precision path takes, tone by tone
       and symbol by symbol, the coefficient that the model holds, which the
       bit-exact demapper check proves equal to the block's, so training error
       and LMS drift stay out of the figure. Each mode prints
       ``GMB-NOISE-TRAINED log2n=<L> mode=<trained|adapting> worst_db=<x>``
       and must reach 60 dB with every loaded tone of every symbol measured.
       Every decision must equal the transmitted point, and 64 sampled
       coefficients are read back after each mode, at least half of which
       must have moved while adapting.
     - ``decision_against_transmitter``
     - implementation noise target
   * - ``slip_bank``
     - Slips and stuffs by command at CE = 0 and CE = 1,280, a slip with a
       TEQ bank switch in one write and in two writes of the same period, an
       offset change, an offset with a stuff, a frame written twice before a
       period start, a reference symbol and a rotor slope. A stuff at D = 0
       is refused and counted once.
     - ``cmd_slip``, ``cmd_stuff``, ``cmd_bank_switch``,
       ``slip_and_bank_switch_one_period``, ``offset_and_stuff_one_period``,
       ``frame_written_twice``, ``stuff_refused_at_d0``
     - corner case slip with bank switch, invariant that banks change only
       between symbols, DR-4 (by command)
   * - ``backpressure``
     - FFT-engine stalls of five to eight symbols and of two to four, and a
       demapper stall. Whole symbols are dropped and counted, no symbol is
       split, and the stream resumes at a symbol boundary. A line disabled in
       mid-symbol abandons its open symbol at the next enable.
     - ``m_fft_backpressure``, ``m_dmp_backpressure``, ``symbols_dropped``,
       ``disable_mid_symbol``
     - corner case backpressure longer than one symbol
   * - ``buffer_room``
     - One line at the build's largest N and CE = 0, where the line's region
       holds exactly two symbols, and an FFT-engine stall of three symbols.
       The symbol that starts while one other is held finds exactly N/2 free
       words and must be admitted, and a later one is dropped. Drops, the
       FFT stream and every equalized tone are checked against the model. A
       copy of the RTL whose room check asks for one word more fails it on
       both builds.
     - none
     - framer region room check at its bound
   * - ``fft_faults``
     - Each return-stream fault once. Every later symbol of every line is
       correct, and the counters are exactly ``SYM_LONG_COUNT`` 2,
       ``SYM_SHORT_COUNT`` 1, ``SYM_UNMATCHED_COUNT`` 1 and
       ``DESC_SKIPPED_COUNT`` 3. The four global status bits raise ``irq``
       and clear by W1C.
     - ``fft_fault_*``, ``m_dmp_error_flag``, ``irq_high``
     - DR-6
   * - ``reset``
     - Global reset in mid-traffic with ``irq`` high, a beat waiting and an
       APB read begun in reset. Then a soft reset of one line with its
       symbols in the buffer and in the FFT engine, a beat of that line
       waiting and a read started back to back with the write. Each access
       must complete at exactly the edge given under `Access after a reset`_,
       and the other lines must be undisturbed.
     - ``global_reset_in_traffic``, ``apb_started_in_reset``,
       ``soft_reset_in_traffic``
     - each reset alone in mid-traffic, with an access in the first cycle
       after it, DR-7
   * - ``regs``
     - Every register's reset value and access type, byte strobes on
       read-write registers, full-word strobes on tables and commands,
       unmapped addresses (taken next to mapped words of the register
       header), unaligned and out-of-size addresses, every refused write of
       "Meeting requests", the two-word snapshot, the VCXO word following its
       register, W1C, and ``irq``.
     - ``apb_pslverr``, ``vcxo_update``, ``irq_high``
     - register map, DR-8 (refused coefficient write while adapting)
   * - ``rate``
     - Every line's AFE at +200 ppm (100 ppm of offset plus a VCXO word of
       10,000) for at least 10 symbols. ``AFE_OVERRUN_COUNT`` stays 0,
       ``s_afe_tready`` never refuses a beat, and every symbol has exactly N
       samples.
     - ``vcxo_update``
     - DR-1 (TEQ path), invariant of exactly N samples per symbol
   * - ``load_swap``
     - A 200-tone bit swap written into the inactive bank under traffic and
       armed three symbols ahead, a swap back, and then a swap armed for a
       sequence number already passed, which takes effect at the next data
       symbol. The loading in every demapper beat matches the bank that its
       symbol's sequence number selects, besides the bit-exact check.
     - ``symbol_on_swapped_loading``, ``load_swap_target_passed``,
       ``m_dmp_bits_*``
     - DR-8 (bit swap)
   * - ``tables``
     - 600 random APB table accesses on every line under traffic. Each
       completes within 20 cycles and the datapath is unaffected.
     - ``apb_table_bubble_wait``
     - "Meeting requests", table access against the unit's own use
   * - ``ref_slope``
     - Reference symbols between data symbols, slips, and a different rotor
       slope for every symbol. Every symbol must use its own slope.
     - ``cmd_ref_send``, ``slope_changed_between_symbols``,
       ``m_fft_ref_log2n_9``
     - DR-2 (without training)
   * - ``ref_lines``
     - Every line sends its own reference window, the line card at N = 8,192,
       8,192, 4,096 and 512 and the CPE at 16,384. Each reference count
       becomes 1.
     - ``m_fft_ref_log2n_*``
     - DR-5 (reference regions, without training)
   * - ``overrun``
     - The AFE of one line runs at a beat every cycle for two symbols, far
       beyond the contract. ``s_afe_tready`` refuses beats, ``AFE_OVERRUN``
       is set and raises ``irq``, ``AFE_OVERRUN_COUNT`` is nonzero, and every
       beat that was taken is still processed bit for bit.
     - ``afe_overrun``
     - AFE stream, input FIFO full
   * - ``frame_change``
     - N and CE changed three times on a running line while another line
       keeps running.
     - ``frame_changed_running``
     - configuration applied at the next period boundary
   * - ``regs_train``
     - Reset values, field masks and byte strobes of the FEQ and correlator
       registers, write refusals of the read-only ones, every new interrupt
       enable bit, the accumulator window as read-only, the end of the
       accumulator and correlation windows, a correlation entry written and
       read back with bit 47 sign-extended, and the refusals of
       ``CMD.TRAIN_START`` and ``CMD.EPOWER_START`` against each other,
       ``FEQ_TRAIN`` and ``FEQ_SCALE`` while training, and ``FEQ_EPOWER``
       while a window is open. A soft reset ends training without
       TRAIN_DONE, and a correlator start without samples stays busy, holds
       slips and ends with a soft reset. The solver and sequencer registers
       get the same treatment: reset values, reserved bits, byte strobes,
       ``SLV_CFG0`` fields one past each limit, an ITERATIONS of 0 in a full
       and in a byte write, and the read-only result and status registers.
     - ``apb_pslverr``
     - "Meeting requests" of training, error power, the correlator and the
       solver
   * - ``feq_train``
     - Training end to end at N = 512 and 1,024 from the periodic source
       through the six-tap loop (0.6, -0.5, 0.35, 0.2, -0.1, 0.05) at 60 dB:
       an average of four symbols, COEF_BUSY and the refused writes while
       waiting for the reference, the sums read during the wait, the
       reference symbol sent between data symbols, every initial coefficient
       read back bit for bit, then three data symbols whose decisions must
       all equal the transmitted points. The loop has a notch of -21 dB at
       0.156 of the sample rate, so the test first requires at least 7
       standard deviations at the worst loaded tone. At 45 dB the notch tones
       keep only about 2, and 16-QAM misses there by noise alone.
     - ``feq_trained_log2n_9``, ``feq_trained_log2n_10``,
       ``decision_against_transmitter``
     - initial coefficients from averaged training tones, DR-2 (reference
       symbol between data symbols)
   * - ``feq_adapt``
     - Channel coefficients turned by about 5 degrees and scaled by 1.08, then
       40 symbols of LMS with STEP 0. Coefficient writes are refused and
       reads may meet a write-back while the line adapts. After freezing at a
       quiescent point every coefficient is read back bit for bit and a write
       is accepted. The mean error power of symbols 36 to 39 must be below a
       quarter of that of the first two.
     - ``lms_converged``
     - decision-directed LMS, DR-8 (refused coefficient write while
       adapting)
   * - ``epower``
     - A window of 16 symbols on a line where every third tone is eight times
       too strong, so its error power passes 2^32. The window's refusals, 150
       pairs read while the FEQ adds into them (each pair whole), EPOWER_DONE,
       and every pair read back afterwards.
     - ``epower_read_during_window``
     - per-tone error power, DR-8 (48-bit read during accumulation)
   * - ``train_epoch``
     - A noise-free periodic line whose two newest symbols are held in the FFT
       engine while ``CMD.TRAIN_START`` (epoch 1), an offset of 5 and a bank
       switch are written in one period. The sums must equal four times the
       last symbol of the new epoch, which the testbench takes from the FFT
       engine, as well as the model's. The reference symbol then sets the
       coefficients, read back bit for bit.
     - ``old_epoch_symbols_held``
     - DR-3
   * - ``cor``
     - A correlator job with L = 8, Nb = 20, D = 4, K = 1 and a shift of 6 on
       a periodic line at N = 512 and CE = 0, refused configurations, the
       refused slip, stuff, offset, frame, configuration and table writes
       during the job, reads during it, COR_DONE, and all 350 entries read
       back. Then a constant signal of -32768 with K = 8 and no shift, which
       saturates every ryy sum at the last of 2^17 samples. The job is ended
       by a soft reset, and the ryy words must hold 2^47 - 1.
     - ``slip_refused_during_pass``, ``correlations_read_back``,
       ``correlator_saturated``
     - correlator 48-bit sums, the hold on timing changes
   * - ``gain_swap``
     - The channel runs at constant transmit power (each point scaled by
       1/sqrt(E_b)), the coefficients put every tone on its unit-energy
       point whatever its loading, and ``GAIN[b]`` brings it back to the
       grid. Every third tone goes from 4 to 6 bits and the next from 6 to 2
       at a target symbol under traffic, with the transmitter swapping at the
       same symbol. ``GAIN`` is an 18-bit value below 2.0, so the
       coefficients carry a factor of 4 and ``GAIN[b]`` = round(sqrt(E_b) x
       2^14), which is 23,170, 51,811 and 106,180 for 2, 4 and 6 bits
       (E_b = 2, 10 and 42). Every decision before and after the swap must equal the
       transmitted point at 60 dB SNR, and the loading in each beat must be
       the one the transmitter used.
     - ``swapped_symbol_decision_bits_2``, ``_4``, ``_6``
     - DR-13
   * - ``stuff_refused``
     - Two stuffs at D = 0, one with an offset of 3 at CE = 0 and one after
       CE is raised to 64. Each request is accepted, STUFF_PENDING is set
       while the line is held and clears within a period once samples flow.
       The refused ones count in ``STUFF_REFUSED_COUNT`` and raise
       ``STUFF_REFUSED`` and ``irq``, the second request is not refused as
       pending, and the applied ones move the window (bit-exact).
     - ``stuff_refused_at_d0``, ``stuff_with_offset_at_ce0``,
       ``stuff_applied_after_refusal``
     - DR-15
   * - ``bank_pending``
     - A bank switch on a disabled line refuses writes to both banks and
       applies at the enable. Under traffic, a write to bank 1 is placed
       between two ``STATUS`` reads around the switch back to bank 0. It
       must be refused if the later read shows BANK_PENDING and accepted if
       the earlier one shows it clear, and every bank 0 write is refused.
       The taps written before the switch are the ones read back and used
       for every kept sample of the switch symbol (bit-exact).
     - ``teq_write_refused_disabled_pending``,
       ``teq_write_refused_after_flip_before_teq``,
       ``teq_write_racing_bank_pending``
     - DR-16 (APB writes)
   * - ``teq_train``
     - One line (line 2 in the line card) at N = 512 and CE = 0 with a
       pass-through bank is trained by its sequencer with L = 8, Nb = 16,
       D = 4, K = 1 and ADJUST = -1. The start is refused on a disabled line,
       and a second start, ``COR_CMD``, ``OFFSET`` and ``TSEQ_CFG`` are
       refused while it runs. Once STEP shows SOLVE the samples are held, so
       the switch period is known to the model. The job must end OK with
       every result register and both banks bit for bit, STEP must then be
       SWITCH, and after the samples resume the sequence ends with DONE,
       ``TSEQ_DONE`` and ``SLV_DONE``. Data symbols through the new bank and
       offset are checked bit for bit.
     - none
     - TEQ training end to end, DR-12 (the chosen delay is not the last
       candidate)
   * - ``slv_interlock``
     - Solver jobs started by firmware on correlation words written through
       the table window. With a job running, and in the line card with it
       queued behind two other lines' jobs, a correlator restart, a bank
       switch, both correlation words, an inactive bank write, a second job
       and job register writes are refused. A pending bank switch refuses
       ``SLV_CMD`` and ``TSEQ_CMD``. A soft reset 48, 16 and 6 cycles before
       the job's end must give ABORTED and leave both banks unchanged.
     - ``slv_job_queued``
     - DR-9, DR-16 (solver start)
   * - ``train_singular``
     - A silent line, then a DC-only line, trained through the sequencer. The
       job must end COND within the test's bound, the sequence must fail at
       SOLVE with ``TSEQ_FAILED`` and ``SLV_FAILED``, and both banks must be
       unchanged.
     - none
     - DR-14
   * - ``train_lines``
     - Line card only. Four lines at N = 1,024, 1,024, 512 and 512 with
       different training symbols start their sequences together. Each line
       is held once its job is queued and resumed after its job ends. At
       least two jobs must be in flight together, every job must end OK with
       its results and banks bit for bit, every sequence must end with DONE,
       and two data symbols per line follow through the new banks.
     - none
     - DR-5 (four regions in training), the job queue
   * - ``retrain_512``
     - Every line runs at N = 8,192. The last line is disabled, and once its
       symbols have left the FEQ it gets N = 512 with CE = 64, a new TEQ bank
       with an offset of 37, new gains, a new loading bank armed for its next
       symbol and coefficients for its new channel. It then runs 12 symbols.
       The other lines must send every symbol with no gap in their sequence
       numbers, no drop, each one reaching the demapper, and at least one
       symbol that overlaps the retraining. In the CPE the single line is
       retrained alone.
     - ``retrain_512_beside_8192``
     - one line retraining at 512 points beside three at 8,192
   * - ``soft_reset_each``
     - Each line in turn is soft-reset with symbols held in the FFT engine
       (2,000 to 4,000 cycles of latency) and a stall of the FFT input of two
       periods, so every line has committed symbols in the buffer. A beat of
       that line and an APB access (a ``STATUS`` read or a coefficient read,
       by turns) follow in the first cycle after the write. The register
       read must complete two cycles after the write and show GEN = 1. The
       reset line must drop at least one symbol and run three more, and the
       other lines must keep their drop count and sequence.
     - ``soft_reset_symbol_in_fft_engine``, ``soft_reset_flushed_committed``,
       ``register_read_after_soft_reset``, ``table_read_after_soft_reset``
     - soft reset of each line alone, DR-7
   * - ``global_reset_busy``
     - Twice, with every line running, the demapper is stalled until the FEQ
       holds a symbol and the FFT engine fills. The second time the FFT input
       is also stalled. ``rst_n`` falls at a random point of a cycle, every
       line presents a beat during reset, and an APB read of ``STATUS`` is
       set up after the second edge. The beat must be taken at the third edge
       and the read must complete at the fourth with zero. Every line then
       reads its reset values and runs again on the coefficients kept over
       reset.
     - ``global_reset_all_lines_busy``
     - global reset in mid-traffic, access in the first accepting cycle
   * - ``table_meet``
     - Under traffic on every line: reference window reads and writes of
       other lines during a reference send (own window refused while
       REF_PENDING), every coefficient rewritten with its own value and
       unused tones with new ones, a new inactive loading bank with a swap
       (active bank and armed bank refused), a new inactive TEQ bank with a
       switch (active bank and pending bank refused), gains rewritten, and
       correlation words read during a job (writes refused). Then a
       coefficient write is refused while the line adapts and must leave the
       staging register as it was.
     - ``ref_window_during_ref_send``, ``coef_write_during_traffic``,
       ``loading_write_during_traffic``, ``teq_bank_write_during_traffic``,
       ``cor_window_during_pass``, ``coef_write_refused_adapting``
     - "Meeting requests", DR-8
   * - ``random_config``
     - Each line runs 40 random steps at once, each one of: FRAME (N = 512 or
       1,024, CE from 0 to 1,280), offset, slip, stuff, new taps with a bank
       switch, a new loading bank with a swap, soft reset, enable or
       disable, reference send and slope. The model judges whether each
       write is refused and checks every symbol. Seeds 1 to 3, with a
       watchdog of 4,000,000 cycles.
     - ``random_*_accepted``, ``random_*_refused``
     - configuration sequences under traffic
   * - ``teq_disable_write``
     - A line at N = 512 and CE = 16 is stopped at the last kept sample of
       its third symbol and disabled 33 cycles later, just outside the input
       FIFO's window. A TEQ bank write starts in the next cycle, three times:
       tap 0 and tap 1 of the bank in use and tap 0 of the other bank. Each
       write must be accepted within 40 cycles, and the symbol that ended
       before the disable must leave bit for bit as the old taps give it. The
       line then runs two symbols on the new taps.
     - ``teq_write_after_disable``
     - "Meeting requests" (bank write after a disable)
   * - ``tseq_lock``
     - One line at N = 512 with tracking on, pilots at N/8 and N/4. The
       sequence is started before lock and must show LOCK until the tracker
       declares it. In CORRELATE, ``LOSS_THRESH`` is set to 0, so the tracker
       drops lock after four symbols, which must restart the job once. A
       second run starts with TRACK clear, sets TRACK in CORRELATE (one
       restart) and writes a pilot while unlocked (no restart). Both runs end
       with RESTARTS = 1, and the model follows the job from its last
       restart, so every correlation, result and tap is checked bit for bit.
     - ``tseq_lock_waited``, ``tseq_restart_on_lock_lost``,
       ``tseq_restart_on_track``
     - training sequencer, DR-17
   * - ``tseq_full``
     - One line runs every step from LOCK to DATA with tracking on: lock,
       correlation, the job with its bank switch and offset, an average of
       four symbols of the new epoch, the reference symbol, and data mode
       with CE = 16, the other loading bank and ADAPT. Every line is held
       from REFERENCE until DATA has written the frame, so the period of the
       frame change is known. The taps, the initial and adapted coefficients,
       every equalized tone and ``TSEQ_IRQ_STATUS`` (0x3F before the frame
       change, then DATA's bit) are checked bit for bit. ``FRAME``,
       ``LOAD_SWAP``, ``FEQ_TRAIN``, REF_SEND and ``TSEQ_DATA`` must be
       refused while it runs.
     - ``tseq_full_sequence``
     - training sequencer end to end
   * - ``tseq_ppm``
     - ``tseq_full`` with a far end whose clock runs 100 ppm fast (seed 1)
       or slow (seed 2). The training source has no clock of its own, so
       once the reference symbol is loaded the tracking source at 30 dB
       pilot SNR feeds the line. The loop must lock and pull the VCXO to
       within half the offset before SOLVE, and every step is checked bit
       for bit as in ``tseq_full``.
     - ``tseq_full_sequence``
     - training sequence at 100 ppm
   * - ``tseq_adapt``
     - ``tseq_full`` with ``TSEQ_DATA.ADAPT`` set and SWAP clear. DATA must
       end at the frame change with ``CTRL.ADAPT`` set, and ``LOAD_SWAP``
       and the adapted coefficients are checked bit for bit.
     - ``tseq_full_sequence``
     - DATA with ADAPT and without SWAP
   * - ``tseq_steps``
     - Each step runs alone (FIRST = LAST) in order, each ending with DONE,
       its own STEP_DONE bit and ``TSEQ_DONE``. Before that the start must be
       refused for FIRST after LAST, for REFERENCE without an average and for
       DATA without a frame change, and ``TSEQ_DATA`` must refuse LOG2N = 8
       and CE = 1,281.
     - ``tseq_each_step_alone``
     - step ranges
   * - ``tseq_fail``
     - A silent line fails in SOLVE (``TSEQ_IRQ_STATUS`` = 0x0403, FAILED,
       ``TSEQ_FAILED``). A second run is disabled in AVERAGE and must fail
       there (0x100F) with its FEQ training still busy. A third run averages,
       then requests a reference symbol that the FFT engine loses. The line
       is stopped half a period before the 16th period start after the
       request, where REFERENCE must still wait, and must fail at that start
       (0x2000).
     - ``tseq_failed_solve``, ``tseq_failed_on_disable``,
       ``tseq_failed_reference_lost``
     - failed steps
   * - ``tseq_stale_lock``
     - One line at N = 512 with tracking on. The first lock measures how
       many cycles the block's lock interrupt trails the tracker model's
       lock (263 in the CPE, 254 in the line card). At the second lock a
       soft reset is written at once (44 cycles after the model's lock), so
       the block's lock pulse arrives after the clear with a sequence number
       below the floor. The test fails unless the write came first. A LOCK
       step started after the reset must still show BUSY and LOCK once the
       pulse has passed, and must end DONE at the third lock.
     - none
     - DR-20
   * - ``tseq_soft_reset``
     - A soft reset in each step in turn ends the sequence with no event:
       BUSY and DONE clear, STEP kept, no step bit. In SOLVE the job ends
       ABORTED, in SWITCH nothing stays pending, and in DATA the new frame
       still applies with no swap armed and ADAPT clear.
     - ``tseq_soft_reset_each_step``
     - soft reset in each step
   * - ``tseq_ref_lost``, ``tseq_ref_tag``
     - One line at N = 512 runs AVERAGE alone and then REFERENCE alone,
       which must succeed with ``TRAIN_DONE``. After a second average,
       REFERENCE is started with the line held, so its SEQ is known, and the
       testbench's FFT engine loses the reference symbol (``tseq_ref_lost``)
       or returns it with bit 15 of its tag flipped, so the FEQ discards it
       (``tseq_ref_tag``). The line is drained when SEQ is 15 past the
       request, where the step must still wait, and again at 16, where it
       must have failed: ``TSEQ_IRQ_STATUS`` = 0x2000, DONE, FAILED, STEP =
       REFERENCE, ``TSEQ_FAILED``, no ``TRAIN_DONE``, one skipped descriptor
       and, with the wrong tag, one unmatched symbol. The line then runs 20
       data symbols, and REFERENCE alone run again must succeed. On the line
       card two bystander lines run beside it.
     - ``tseq_reference_plain``,
       ``tseq_reference_timeout_FaultLostSymbol``,
       ``tseq_reference_timeout_FaultWrongTag``
     - REFERENCE time-out
   * - ``tseq_ref_lost_full``
     - The whole sequence from LOCK to DATA with the reference symbol lost.
       It must fail in REFERENCE (0x201F) as above, the line runs 20 data
       symbols, and a second sequence from REFERENCE to DATA must reach data
       mode (0x0060).
     - ``tseq_full_reference_timeout_FaultLostSymbol``
     - REFERENCE time-out in a whole sequence
   * - ``bringup``
     - Line card only. All four lines are set up from power-up and start
       the whole sequence together without tracking. Each line is held while
       its job waits or runs and again from REFERENCE until DATA has written
       the frame. Every job must end OK with its results and taps bit for
       bit, at least two jobs must be in flight together, and the
       coefficients of every line are read back after three data symbols.
       The test prints the cycles from the release of reset to the last
       bank switch and to the last line's data mode. CI runs it at N = 512
       with L = 8, Nb = 16 and D = 4.
     - none
     - bring-up of every line through the job queue

Training times
--------------

The training tests print how long the sequence took, counted in ``clk``
cycles from the accepted ``TSEQ_CMD.START`` to the read that shows BUSY
clear, and how long the job took from the first read that showed SOLVE. These
are small jobs (L = 8, Nb = 16, D = 4, 24 iterations, K = 1), and the samples
are held while the job runs, so the sequence time also includes the wait for
the first period after the samples resume. Seed 1 gives:

.. list-table::
   :header-rows: 1

   * - Test
     - Line and N
     - Solver job
     - Whole sequence
   * - ``teq_train`` (CPE)
     - 0, 512
     - under 159,213
     - 187,803
   * - ``teq_train`` (line card)
     - 2, 512
     - under 155,280
     - 212,241
   * - ``train_lines``
     - 3, 512
     - queued
     - 210,736
   * - ``train_lines``
     - 2, 512
     - queued
     - 363,410
   * - ``train_lines``
     - 1, 1,024
     - queued
     - 525,694
   * - ``train_lines``
     - 0, 1,024
     - queued
     - 676,131

In ``train_lines`` the four jobs share the one solver and run in the order in
which their correlations ended, so the lines at N = 512 come first and each
later line waits for the jobs ahead of it. The lines finish 150,000 to 162,000
cycles apart, which is one job each.

Bring-up of the line card
~~~~~~~~~~~~~~~~~~~~~~~~~

``make bringup`` runs ``bringup`` at the largest job the interface allows on
every line of the line card: N = 8,192, L = 32, Nb = 128, D = 32, 24
iterations and K = 1. Times count from the release of reset, so they include
firmware's own set-up (training symbols and tables over APB) and the wait for
the first periods, but no pilot lock, because the lines run without
tracking. The held samples shift each line's switch and frame change by less
than one period (0.23 ms at N = 8,192). Seed 1 gives:

.. list-table::
   :header-rows: 1

   * - Run
     - Last bank switch
     - Last line in data mode
     - Make target
   * - CI form, N = 512, L = 8, Nb = 16, D = 4
     - 714,627 cycles (1.839 ms)
     - 750,553 cycles (1.931 ms)
     - ``make test``
   * - Full size
     - 107,032,769 cycles (275.4 ms)
     - 107,595,995 cycles (276.9 ms)
     - ``make bringup``

The four jobs run one after another on the one solver, and at full size each
takes about 26 million cycles (32 delays), so the lines switch their banks
26.6 million cycles apart and the last one about four jobs after reset. FEQ
averaging, the reference symbol and the frame change then add about 560,000
cycles (six periods) per line. The full run takes 20 to 30 minutes in the
simulator and makes about ten million model checks.

Access after a reset
--------------------

The ``reset`` test releases ``rst_n`` at a falling edge of ``clk`` and counts
rising edges from there. The block leaves reset on the second edge, so the
third is the first edge at which a port may accept a transfer.

.. list-table::
   :header-rows: 1

   * - Reset
     - Access
     - Completes at
   * - global
     - AFE beat presented during reset
     - third rising edge after ``rst_n`` rises
   * - global
     - APB read whose setup phase started during reset
     - fourth rising edge after ``rst_n`` rises
   * - soft reset of line l
     - beat of line l presented in the cycle after the write
     - first rising edge after the write completes
   * - soft reset of line l
     - APB read set up at the falling edge after the write
     - second rising edge after the write completes

The test fails if any of these lands one edge early or late.

Pilot loop at the top level
---------------------------

With ``CTRL.TRACK`` set, the tracker closes the timing loop through the
testbench. The line is fed by the model's tracking source, a DMT transmitter
with 16-QAM on every tone and the point (1, 1) on two pilots at N/8 and N/4.
It computes each sample at the far-end time that the line's VCXO model gives,
which is a fixed offset plus 0.01 ppm per LSB of the word that the block last
strobed on ``vcxo_word``. The channel is flat and the noise is set for a pilot
bin SNR of 30 dB. The source starts CE/2 samples early, so the window can
drift half a prefix either way without taking samples of the next symbol, and
framer symbol s is transmitter symbol s.

The model runs the tracker model on the same tagged TEQ outputs as the block.
Its requests become slips and stuffs one period start after the symbol that
made them, because a request leaves after the next period has begun. Every
VCXO strobe is compared with the word the tracker model made for that
symbol. The rotor slope of a data symbol's record is the tracker model's slope
before that symbol's own update, so Z and E are predicted bit for bit while
TRACK is set. Only the record committed around a write that changes TRACK is
not checked, because the write may land on either side of the commit. A
skipped tone is counted under "rotor slope from the tracker". Reads of the
tracker's read-only words while traffic runs are not checked, and the words
it writes (COS, SIN, RECIP) are read only at quiescent points.

The lock figure is measured as the tracker document defines it, from the
far-end times of the first and last kept sample of every symbol. The held
delay is the mean true delay of the capture symbols less the moves applied
since the first of them. After the lock interrupt the test drains every
stream, writes FEQ coefficients for the held delay and resumes. From then on
every decision must equal the transmitted point.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Cover
     - Requirement
   * - ``track``
     - One line at N = 4,096, CE = 640, reset gears, gains from the tracker
       document's formulas for N + CE. Seed 1 runs at +100 ppm and seed 2 at
       -100 ppm. The LOCK interrupt must come within 100 symbols (the value
       of ``SYMBOLS`` read at the pulse), the RMS phase error after lock
       must be under 0.01 sample, LOCK_LOST must stay clear, at least one
       tracker slip or stuff must apply, ``AFE_OVERRUN_COUNT`` must stay 0,
       and every decision of the 40 symbols after the retune must be right.
       It prints ``GMB-TRK n=<N> ce=<CE> line=<l> offset_ppm=<p>
       lock_symbols=<n> rms_phase=<x>``.
     - ``vcxo_update``, ``decision_against_transmitter``
     - lock target, DR-4, DR-10
   * - ``track_lines``
     - Line card, N = 1,024, CE = 128, the four lines at +200, +150, -100 and
       +60 ppm, each on its own VCXO, and a correlation job started on line
       1 while the loops acquire. Every line must lock within 100 symbols and
       decide right after the retune. The FIFO must never refuse a beat.
       The RMS figure is printed but not judged, since the target is stated
       at 100 ppm only.
     - ``track_with_correlator``
     - DR-1 (correlator and tracker)
   * - ``track_expiry``
     - Tracker requests that control drops while a correlation job runs,
       timed through ``SYMBOLS`` and both ``STATUS`` registers, see the pilot
       tracker verification document.
     - ``track_request_forgotten``
     - interface, meeting requests
   * - ``track_drops``
     - Beats at the TEQ's fastest rate until the Goertzel queue drops some.
       ``DROPS``, ``SYMBOLS`` and the bins are judged by the test.
     - ``track_goertzel_drop``
     - tracker throughput
   * - ``track_gears``
     - Every gear after a loss of lock, re-references, single pilots, mix and
       capture lengths, refused accesses, a frame change and a soft reset.
     - ``track_gears_*``
     - tracker registers, coverage
   * - ``track_limits``
     - Starts from idle at both ends of the VCXO word.
     - ``track_gears_after_saturation``
     - tracker registers
   * - ``track_arm``
     - N = 512, CE = 16. TRACK is set in the first cycle after the second
       pilot write, a beat or two before a period start, so the next symbol
       begins while the coefficient jobs run. Seed 1 at +100 ppm and seed 2
       at -100 ppm. Every word must match the model, and the lock target is
       judged as in ``track``.
     - ``track_set_during_jobs``
     - TRACK interlock
   * - ``track_pilot_off``
     - Pilot 0 switched off while the loop tracks. ``BIN0_RE`` and
       ``BIN0_IM`` are read at a quiescent point after the restart, where the
       model compares them, and must read 0. The loop must then lock on pilot
       1 alone.
     - ``track_gears_pilot1_alone_locked``
     - tracker registers
   * - ``track_top_tone``
     - Pilot 1 at full scale on the highest tone (k = N/2 - 1) at N = 512,
       from acquisition through lock, seeds 1 and 2. The same test runs in
       ``make track-full`` at N = 16,384 (CPE) and 8,192 (line card).
     - ``vcxo_update``
     - corner case: pilot on the highest tone at full scale
   * - ``track_empty_tone``
     - The steps of ``track_gears`` with single pilots, then pilot 1 moved to
       the highest tone (k = 255 at N = 512, no signal there) for eight
       symbols, moved back, and a start from idle. Every word must match the
       model, and the loop must lock again.
     - ``track_gears_track_again``
     - corner case: pilot on the highest tone

The lock target itself is stated at N = 16,384. ``make track-full`` runs it on
the RTL outside CI: the CPE at N = 16,384 with CE = 0 and 1,280, the line card
at N = 8,192 and CE = 640 with all four lines tracking, and both builds at
N = 512 and CE = 40, each at +100 and -100 ppm. It also runs eight seeds of
the condition with the worst tail in ``make lock`` (CE = 1,280 at +100 ppm)
and the full-scale pilot on the highest tone at the largest N of each build.
Each run takes up to 16 million cycles. ``make lock`` runs 1,024 closed loops
on the model, 256 per CE and sign.

Results of ``make test`` on seeds 1 and 2 with the armed start, the
critically damped acquisition and ``MIX`` = 51:

.. list-table::
   :header-rows: 1

   * - Run
     - Lock (``SYMBOLS``)
     - RMS phase error after lock (sample)
     - Result
   * - ``track`` CPE, +100 ppm and -100 ppm
     - 88, 88
     - 0.0039, 0.0028
     - passes
   * - ``track`` line card, +100 ppm and -100 ppm
     - 88, 88
     - 0.0039, 0.0028
     - passes
   * - ``track_lines``, lines 0 to 3
     - 88 on every line
     - 0.0053, 0.0024, 0.0041, 0.0035
     - passes
   * - ``track_arm`` CPE and line card, +100 ppm and -100 ppm
     - 88 in each
     - 0.0033, 0.0036 and 0.0032, 0.0037
     - passes
   * - ``track_top_tone`` CPE and line card, +100 ppm and -100 ppm
     - 88 in each
     - 0.0021, 0.0018 and 0.0020, 0.0018
     - passes
   * - ``track_pilot_off``, ``track_empty_tone``, ``track_gears``,
       ``track_limits``, ``track_expiry``, ``track_drops``, ``tseq_lock``,
       ``tseq_full``, ``tseq_soft_reset``, both builds
     -
     -
     - pass

Every VCXO word, slip, FFT-out sample and demapper beat matched the model in
these runs, and the model declared lock at the same symbol as the block.

Planned tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it will show
   * - ``train_lock``
     - DR-17 at a 100 ppm offset. ``tseq_lock`` already shows the lock step,
       the held timing and the restart on a loss of lock at 0 ppm. What is
       left is the same sequence with the VCXO pulled, where the tracker
       slips before lock and its requests must be dropped while the job runs.

The pilot tracker keeps its own slip or stuff request pending until a tag
shows it applied or refused, and asks nothing new meanwhile. That rule is
checked in the tracker's unit testbench, which also runs stuffs at CE = 0
that must be refused and asked for again. At the top level the tracker's
requests are checked in ``track`` and refused stuffs by command in
``stuff_refused``.

Not yet covered
---------------

DR-17 is covered at 0 ppm only, by ``tseq_lock`` and ``tseq_full``. The
control unit's guard against a lock event from before a soft reset or frame
change is not driven, because the block's tracker would have to declare lock
within a few cycles of the reset. The shortening SNR target, DR-11 and the
solver budget are measured by the model's accuracy run and the solver's unit
testbench, not at the top level. The parts of DR-2, DR-4 and DR-7 that need a
retrained line under tracking are open as well. DATA with ADAPT but without
SWAP is not run, because the first symbol that adapts depends on cycle timing
the model does not know. Partial-strobe writes to ``SLV_CMD`` and
``TSEQ_CMD`` are driven once each, in ``tseq_steps``.

An error power sum reaching 2^48 - 1 needs about 2^17 symbols and is left to
the unit's own checks. The outcome of a status event and a W1C write meeting
in one cycle cannot be placed at the ports with certainty, so it is left to a
bound assertion.
