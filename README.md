# Gambrel-EQ and Gambrel-VX

Gambrel-EQ is a VDSL2 receive equalizer written in SystemVerilog. It takes
16-bit AFE samples, shortens the channel with a time-domain equalizer (TEQ),
frames the symbols for an external FFT engine, and equalizes the returned
tones one tap per tone (FEQ) before they go to the demapper with their slicer
error. The TEQ is trained on chip from correlations by a binary32
eigen-solver, and a Goertzel pilot tracker keeps the sampling clock locked. It
comes in a one-line CPE build and a four-line line-card build, both at
388.608 MHz on ASAP7.

Gambrel-VX (`gmb_vec`) is its first companion, the line card's vectoring
block, a top of its own that can be used alone. Upstream, placed between the
FFT engine and the equalizer's FEQ, it cancels the far-end crosstalk among the
four lines. Downstream it precodes the mappers' tones before the IFFT engine.
Both directions adapt on chip from errors on sync symbols. It shares the
equalizer's common wrappers, flow and CI, and none of its units.

Release 1.0 of the equalizer is out, and main now carries the equalizer's
fixes since then and the vectoring block. The next release, 2.0, is to carry
both blocks. It is not cut yet: the vectoring block's sign-off still misses the clock in
the whole-block synthesis estimate and has its other open points in the known
issues below, which also list the targets that are still missed, the waivers
and the checks that were not run.

```
              +------------------------------ gmb_eq_core --------------------------------+
  AFE ------->| input FIFO -> framer timing -> TEQ filter -> framer buffer -> read side ---|--> FFT engine
              |               (sample tags) |  (2 banks)  |  (whole symbols)  |           |
              |                             v             v                   v           |
              |                        correlator    pilot tracker       descriptors     |
              |                             |        (Goertzel, loop)         |           |
              |                        eigen-solver                           v           |
  FFT engine->|-----------------------------------------------> FEQ: match, coefficient,  |--> demapper
              |                                                 gain, rotor, slicer, LMS  |
  APB ------->| control: registers, tables, interrupts, records, training sequencer      |--> irq, VCXO
              +---------------------------------------------------------------------------+
```

```
              +------------------------------- gmb_vec --------------------------------+
  FFT engine->| us buffer (sets, order) -> us matrix (canceller, sync errors) ---------|--> equalizer FEQ
              |                               |        ^                               |
  CPE reports>| update unit (reports, sync-error walk, reciprocal) -> C, D/R and P stores|
              |                               v        |                               |
  mappers --->| ds buffer (sets, order) -> ds matrix (precoder, sync table) -----------|--> IFFT engine
  APB ------->| control: registers, pilots, pattern and store windows, counters       |--> irq
              +-------------------------------------------------------------------------+
```

## Features

### Gambrel-EQ

| Feature | State |
|---|---|
| CPE build (1 line, 2 samples per AFE beat, N up to 16,384) and line-card build (4 lines, N up to 8,192) from one source | built, tested at the top level |
| Framer: FFT sizes 512 to the build's largest, cyclic extension 0 to 1,280, symbol offset, slip and stuff, shadowed frame configuration, sample tags with sequence, generation and TEQ epoch | built, tested at the top level, proved at small sizes |
| Framer buffer: whole-symbol admission and drop with counters, commit order across lines, reference symbol per line | built, tested at the top level, write side proved |
| TEQ filter: 32 taps, two banks per line switched only at a period start, 8 or 16 pipelined multipliers, staged solver taps committed in one cycle, bank writes held while a disabled line drains | built, tested at the top level, bank change proved |
| Correlator: ryy, cross-correlation and rxx over 40 lags per pass, 48-bit saturating sums, hold on slips and stuffs during a pass | built, tested at the top level |
| Eigen-solver: binary32 with four multiply and four add lanes, divider and square root, Cholesky with the pivot test on the unloaded Ryy, shifted inverse iteration with bounded retry, best delay, 18-bit taps, four-entry job queue | built, bit for bit against the model in its own testbench (24 accuracy loops on the RTL) and at the top level, queue order and loop bounds proved |
| Pilot tracker: Goertzel bins, phase detector, a start armed until the coefficient jobs end, critically damped acquisition, capture over 32 symbols, wide and narrow PI gears, VCXO word, slip and stuff requests with expiry and a hold after a refused stuff, rotor slope, lock tagged with its symbol | built, bit for bit in its own testbench and tested at the top level |
| FEQ data path: one tone every two cycles, coefficient with per-tone shift, per-loading gain, rotor, slicer for 0 to 15 bits, descriptor matching with recovery from return-stream faults, timing records | built, tested at the top level, framing proved |
| FEQ adaptation and training: decision-directed LMS, error power over 2^E symbols, training average over 2^A symbols of a named TEQ epoch, initial coefficients through a pipelined reciprocal | built, tested at the top level |
| Training sequencer per line: lock, correlation with restart on loss of lock, solver job, bank switch with the offset of the chosen delay, FEQ averaging, reference symbol (failing after 16 periods if it is lost), data mode with cyclic extension, loading swap and LMS; any range of steps, done and failed interrupts per step | built, tested at the top level on both builds |
| Control: APB4 registers, table windows with bounded wait, two-word snapshot and staging, per-line soft reset, interrupts with status, enable and write-one-to-clear, C register header | built, tested at the top level, refusals proved |

### Gambrel-VX

| Feature | State |
|---|---|
| Buffers, both directions: per-line areas of 8,192 tones, global arrival order, sets by set index with the configuration captured at opening, completion, closure by time-out and by a stalled input, missing members as zero, late, duplicate, wrong-size and cut symbols passed and counted, flush that lets the symbol being sent finish and drops every other, including one the matrix has begun to compute | built, tested at the top level, arrival order and head offer proved for 12 cycles from reset |
| Matrices, both directions: unit diagonal and 12 off-diagonal Q2.14 terms per tone, band, one tone every two cycles with two complex lanes, rounding and saturation with SAT, pass-through of everything else; upstream sync errors e = z - D x of complete sync sets, without a multiplier; at a flush, symbols taken but not shown are dropped and counted, the one being read ends at once, and sync sets cut short end the update unit's error window | built, bit for bit against the model at the top level, flush cases in its own testbench |
| Sync: reference of set index, superframe phase and sync count moved by the step in set index, pilot sequences up to 256 per line, sync pattern, sync scale, downstream sync table | built, tested across the seq wrap and a lost sync set, phase and count proved against a step-by-step count |
| Coefficient stores: one row per word, read-modify-writes behind a pending list so that APB writes, updates and clears that meet on a row all land in acceptance order, APB windows with a bounded wait, clears per direction and per line, refusal of a vectored-mask change that meets a clear; upstream direct-path store with a pipelined reciprocal | built, tested at the top level and in its own testbench, row order proved |
| Update unit: downstream reports with a 64-sample queue and backpressure, decimation, age, adapt, incomplete-set and band drops, all counted; upstream walk after each complete sync set with Newton-scaled steps, diagonal-only adaptation of a joining line, columns held until R is valid | built, bit for bit at the top level, every report sample's fate proved |
| Control: APB4, every register of the block, pilot tables, pattern, coefficient and direct-path windows with a two-word snapshot, per-line counters, interrupts with status, enable and write-one-to-clear, C header `sw/gmb_vec_regs.h` | built, tested at the top level and in its own testbench |
| Integration with the equalizer: the line card with the canceller between its FFT engine model and its FEQ, four lines with FEXT at N = 8,192, and a line retraining at N = 512 beside three vectored lines | built, tested (`make vec-int`) |

The interface, registers and numerics are specified in `doc/interface.rst`.
The unit documents in `doc/` explain the design, `doc/testplan.rst` lists the
tests, `doc/verification.rst` the coverage, checkers and mutant table,
`doc/formal.rst` the proofs, `doc/design_review.rst` the review findings with
their tests, and `syn/README.rst` synthesis and layout. The vectoring block is
specified in `doc/vec_interface.rst`, explained in `doc/vec.rst` and its unit
documents (`doc/vec_*.rst`), and verified as `doc/vec_testplan.rst`,
`doc/vec_verification.rst`, `doc/vec_formal.rst` and `doc/vec_integration.rst`
describe.

## Using it

| Command | What it does |
|---|---|
| `make lint elab test coverage formal` | the test command: lint of both equalizer builds and the vectoring block, elaboration by synthesis, the models' selftests, unit and top-level tests of both blocks and the integration bench, line and branch coverage in Verilator with its floors and cover points, and the formal proofs |
| `make mutants` | deliberate RTL faults from `dv/mutants/table.tsv`, each run on a copy against its test |
| `make synth` | full-size synthesis of both equalizer builds and the vectoring block at the slow corner, cells and area per unit; fails where a netlist's timing estimate misses the clock |
| `make pnr` | the release sign-off of both blocks: synthesis, layout of every unit of both equalizer builds and the vectoring block, the sign-off tables, equivalence of each routed unit with its RTL, and the gate-level runs of each netlist; every step runs and the last lines name each one that failed (see `syn/README.rst`) |
| `make gate` | synthesis, then the smoke test on each netlist and the reset check from unknown values |
| `make noise` | implementation noise per FFT size |
| `make accuracy`, `make accuracy-rtl` | the solver model against SciPy on 200 synthesized loops, and 24 of them through the RTL solver |
| `make lock`, `make track-full` | lock time and phase error of the pilot loop on the tracker model (1,024 runs, with worst, 99th percentile and median per condition), and on the RTL at the largest sizes |
| `make bringup` | power-up training of the four line-card lines at the largest job |
| `make unit-NAME` | one unit testbench (`common`, `fpu`, `slv`, `goertzel`, `trk`, `ctl`, `reset_x`, `vec_buffer`, `vec_matrix`, `vec_coef`, `vec_update`, `vec_ctl`, `reset_x_vec`) |
| `make vec-int` | the integration bench of the line card and the canceller, with the SNR gain per line |
| `make synth-vec`, `make pnr-vec`, `make gate-vec` | synthesis, layout with equivalence, and gate level of the vectoring block alone |

`.ci/run` installs what the machine lacks, runs the test command (building
the coverage models first, because they start the longest chain), then the
mutant table, and ends with one count of the whole run. The tools that run
each step, and their versions, are listed in `tools/README.rst`.

## Measured results

### Gambrel-EQ

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Implementation noise below signal, worst loaded tone, CPE, N = 512 to 16,384, loaded coefficients | at least 60 dB at every size | 66.7 dB (N = 16,384) to 69.6 dB | `make noise` |
| Same, line card, N = 512 to 8,192 | at least 60 dB at every size | 69.0 dB (N = 4,096) to 75.3 dB | `make noise` |
| Same, coefficients trained by the FEQ, then adapting, both builds | at least 60 dB at every size | 67.8 dB to 71.7 dB | `make noise` |
| Shortening SNR of the solver against SciPy's double-precision solution, 200 loops at 8, 16 and 32 taps and windows of 16 to 128 | within 0.5 dB | 199 of 200 within, worst 0.512 dB (loop 126) | `make accuracy` |
| Same, 24 of the loops (loop 126 among them) through the RTL solver | bit for bit with the model | 24 of 24 bit for bit in MSE, delay, residual and taps, unit norm and residual bound checked on every job | `make accuracy-rtl` |
| Solver cycles per delay candidate, 32 taps, window 128, 24 iterations, on the RTL | at most 2,000,000 | 677,722 | `make unit-slv` |
| Lock at ±100 ppm, 30 dB pilot SNR, N = 16,384, CE 0 and 1,280, 1,024 runs of the tracker model (256 per CE and sign) | within 100 symbols | 88 symbols in every run | `make lock` |
| RMS sampling-phase error after lock, same runs | under 0.01 sample | 1,022 of 1,024 runs under; worst 0.0201 and 0.0103 (the two misses), 99th percentile 0.0073 to 0.0081, median 0.0041 to 0.0043 per condition (before the acquisition change 32 runs above, worst 0.37) | `make lock` |
| Lock and RMS phase error on the RTL, 30 dB pilot SNR, N = 16,384, CE = 1,280: `track_n16k_ce1280` seed 2 (-100 ppm), `track_n16k_worst` (+100 ppm) seeds 1 to 7, and the full-scale pilot on the highest tone at N = 16,384 (CPE) and 8,192 (line card) | within 100 symbols, under 0.01 sample | lock at 88 in every run; 0.0027 (0.0124 on the previous RTL), 0.0013 to 0.0055, and 0.0018 and 0.0010; the other track-full entries were not run on this revision | `make track-full` |
| Lock and phase error in the block, ±100 ppm, N = 4,096, both builds, and four lines | within 100 symbols, under 0.01 sample | 88 symbols, 0.0024 to 0.0053 sample | `make test` (`track`, `track_lines`) |
| TRACK set in the first cycle after the pilot writes, N = 512, both builds; full-scale pilot on the highest tone, N = 512, both builds | bit for bit with the model, lock target | every word, request and beat as the model, lock at 88, 0.0018 to 0.0037 sample | `make test` (`track_arm`, `track_top_tone`) |
| Bring-up of the four line-card lines from reset, N = 8,192, 32 taps, window 128, 32 delays | | last bank switch after 275.4 ms, last line in data mode after 276.9 ms | `make bringup` |
| Clock, whole build, slow corner, synthesis estimate with layout loads | 388.608 MHz (2,573 ps) | met with 26 ps to spare (CPE, FEQ accumulator read into the adaptation's slot buffer) and 40 ps (line card, correlator lane products); the synthesis gives the same figures on the same RTL | `make synth` |
| Layout of each unit, every net routed, no router DRC violation, setup (WC) and hold (BC and WC) | no negative slack | 18 of 18 units met on the current RTL in one clean-clone run, worst setup 90 ps (line-card FEQ, WC), worst hold 6 ps (BC) | `make pnr` |
| Equivalence of each routed unit with its RTL | proved | 18 of 18 units proved on those layouts, the longest in 675 s (CPE tracker) | `make pnr` (`eq-BUILD-UNIT`) |
| Gate level: each build's synthesized netlist | passes a top-level test and leaves reset from X with every control output known | smoke test passes on both netlists, every control output known from the second cycle of reset, in the same run | `make pnr`, `make gate` |
| Line and branch coverage of the RTL over the top-level tests | 90% of lines and branches, every cover point | 98.9% of lines and 98.0% of branches over both equalizer builds and the vectoring block, every equalizer unit above 95% of branches (tracker 98.2% and 96.1%), 77 of 77 cover points, over every run | `make coverage` |
| Formal proofs | every set proved, bounded depths stated | 9 sets proved, unbounded except the line-card TEQ bank-done latency (32 cycles) | `make formal` |
| Mutant table (deliberate test bugs), both blocks | every row killed or proved equivalent, at most two waived, half in control logic | 49 rows (m006 left with its line), 29 in control logic: 44 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Whole CI run, 8 cores, both blocks | within half an hour | 31.3 min in a clean clone with an empty HOME, closing with 482 passed, 0 failed; missed by 1 min 16 s | `.ci/run` |

Cells, area and macros per unit of each build are in `syn/README.rst`
(`make synth`): 344,872 cells and 204,093 um2 with 50 macros in the CPE,
484,970 cells and 361,898 um2 with 87 macros in the line card. Both builds
are far past 40,000 cells, so `make pnr` lays them out unit by unit from one
`syn/config.mk` and one SDC.

### Gambrel-VX

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Output rate, four vectored lines at N = 8,192 and CE = 0, sync sets every few symbols, each direction | one tone every two cycles | 0.500 tones per cycle upstream and downstream | `make test` (`vec_rate`) |
| First tone of a set after its last member's last tone | within 64 cycles | 24 cycles upstream, 18 downstream, worst | `make test` (`vec_rate`) |
| APB window access during sync sets | within 64 cycles | 13 to 15 cycles | `make test` (`vec_rate`) |
| Residual crosstalk after 40 sync sets from cleared tables, binder channel with FEXT at about -50 dB | within 3 dB of the double-precision first-order solution | -81.3 dB upstream and -78.1 dB downstream, against -98.0 and -99.6 dB for the first-order solution (missed, see known issues); the model's own coefficients give -81.6 and -77.8 dB | `make test` (`vec_converge_us`, `vec_converge_ds`) |
| Sync sets to converge from cleared tables | measured | 28 upstream and 7 downstream to 20 dB below the raw crosstalk, 39 and 10 to within 1 dB of the final residual | `make test` (`vec_converge_us`, `vec_converge_ds`) |
| SNR gain per line, line card with the canceller, four lines with FEXT at N = 8,192 (two seeds) | measured | 10.0 to 17.3 dB, each within 0.1 dB of the gain that the double-precision zero-forcing tables predict | `make vec-int` |
| Integration: every data symbol reaches the demapper, no descriptor skipped, framer never waits for a descriptor slot in steady state | as stated | met at N = 8,192 with four lines (4 of 8 descriptors in flight at peak), and with a line retraining at N = 512 and CE = 64 (7 of 8); a retraining line at CE = 0 fills all 8 (see known issues) | `make vec-int` |
| Line and branch coverage of every vectoring unit | 90% of lines and branches, every cover point | per unit 98.2% to 100% of lines and 96.3% to 99.4% of branches, 99.0% and 97.9% over the block, every vectoring cover point, over all 33 runs | `make coverage` |
| Formal proofs of the vectoring block | every set proved, bounded depths stated | sync tracker (k-induction), every report sample's fate (PDR), coefficient row order (k-induction) and the bank write queue (PDR) proved; buffer arrival order and head offer bounded at 12 cycles from reset | `make formal` |
| Mutant rows of the vectoring block (deliberate test bugs) | every row killed or proved equivalent, half in control logic, no new waiver | 12 rows m042 to m053, 9 in control logic: 11 killed by their tests, m046 proved equivalent by eqy, none waived | `make mutants` |
| Clock, whole block, slow corner, synthesis estimate with layout loads | 388.608 MHz (2,573 ps) | met with 1 ps to spare, on a stage of the upstream direct-path store's reciprocal divider; the synthesis gives the same figure on the same RTL (see known issues for the margin) | `make synth` (`synth-vec`) |
| Layout of each vectoring unit (8 parameter sets), every net routed, no router DRC violation, setup (WC) and hold (BC and WC) | no negative slack | 7 of 8 met in the same run, worst hold 6 ps (BC); the upstream buffer misses setup at WC by 147 ps from `s_tid` to `s_tready` (missed, see known issues) | `make pnr` |
| Equivalence of each routed vectoring unit with its RTL | proved | 8 of 8 proved on those layouts, each in under a minute | `make pnr` (`eq-vec-UNIT`) |
| Gate level of the vectoring block | passes a top-level test and leaves reset from X with every control output known | `vec_smoke` passes on the netlist, every control output known from the second cycle of reset, in the same run | `make pnr`, `make gate-vec` |

`make synth-vec` gives 201,900 cells and 499,040 um2 with 140 macros for the
whole vectoring block, per unit in `syn/README.rst`.

## Known issues

| Item | State |
|---|---|
| Tracking tail on the model | 2 of the 1,024 runs of `make lock` end above 0.01 sample: CE = 0, +100 ppm, seed 23 (0.0201), where pilot 0's noise in the last acquisition symbols leaves a drift through capture, and CE = 1,280, +100 ppm, seed 86 (0.0103), the offset of the averaged references. Mixing pilot 1 into the second half of acquisition removed both in the model but failed on the RTL at the top level (`track_n16k_worst` seed 2, 0.0212, pilot 1's start reference spoiled by data-tone leakage), so it was taken out. A fresh reference at the middle of acquisition before the mix is the next step and was not done |
| Solver accuracy | 1 of 200 loops misses the 0.5 dB target by 0.012 dB (loop 126, where the solver picks another delay than SciPy), so `make accuracy` reports a failure. 18 of 2,022 eigenpairs end over 0.5 dB above the smallest eigenvalue, in the double-precision path too, because 24 iterations do not separate close eigenvalue clusters. 3 delays that were not chosen (loops 111 and 177) report residuals up to 0.028, above the 2^-6 bound that the specification states for the chosen delay |
| Solver job bound | the cycle bound of a whole job is derived by hand. The proofs cover the queue's bound with an abstract engine and every loop counter of the sequencer, not the whole job |
| Tables in flops | in the line card the TEQ coefficient banks (4,608 bits, every tap of a group read in every cycle) and the correlator's accumulators (7,680 bits, a read-modify-write for every item) stay in flops, because a one-port macro behind the RAM wrapper cannot serve them without a redesign |
| Formal bounds | the line-card TEQ bank-done latency is proved for 32 cycles only, the bound of a held TEQ bank write for one line only, and the FEQ's progress while it waits for a timing record is not proved |
| Untested at the top level | a wrap of SEQ during the REFERENCE wait, because SEQ cannot be set and 65,536 periods take over 100 million cycles. The model cannot time a REFERENCE time-out when a period starts within 8 samples of the request, because it has no cycle count to place the block's request 36 cycles after its own, so the tests avoid that case |
| Tracker request at the end of a correlation job | the interface specification leaves free whether a tracker request made for the period start that ends a job's last pass is carried out. The model carries it out, which the CPE always does. In the line card the last pass's write-back can wait behind other lines' clears, and a run in which the block then drops the request would fail on the model; no test makes that case |
| Specification figures not measured | the take of a reference symbol can come up to 7 cycles before its first beat on `m_fft`, and a period start accepted 19 to 51 cycles (line card 14 to 46) before a TRACK write may or may not count toward arming. Both outer figures come from reading the RTL. Runs of the existing tests showed 4 cycles for reference symbols and input FIFO waits of at most 2 cycles |
| Drop test | `track_drops` accepts one more dropped beat than the unmeasured symbols account for, because the symbol open at the read may hold the burst's last dropped beat. The checker's assertions judge every record |
| Mutant table | two rows stay waived with their reasons (m013, m014) |
| Vectoring residual crosstalk | after 40 sync sets the residual is -81.3 dB upstream and -78.1 dB downstream, where the target is within 3 dB of the double-precision first-order solution (-98.0 and -99.6 dB). Each update is rounded to the Q2.14 coefficient, so a coefficient stops moving within about 2^(STEP-1) of its last bit (2^-14, -84 dB) from its target. Reaching the target needs guard bits below the stored coefficient, which the 96-bit row does not have. The convergence tests check 20 dB below the raw crosstalk and agreement with the model's own coefficients within 1 dB |
| Vectoring clock margin | `make synth-vec` meets 2,573 ps with 1 ps to spare (from -157 ps): the matrix adds each tone's products in carry-save form, the coefficient stores answer the window from flops, and the buffer's set closures and order no longer start from its input ports. The next paths, a stage of the upstream reciprocal's divider and the downstream buffer's order flops into its last closed index (21 to 23 ps in the unit), were not shortened, so a small change of the RTL can tip the estimate. The netlist before buffering is worst at -860 ps, inside the upstream store from its pending list to the RAM address, which the store's own layout meets |
| Vectoring upstream buffer layout | `make pnr` fails on one unit: the upstream buffer misses setup at the slow corner by 147 ps on the path from `s_tid` through the set lookup and the first tone's stall to `s_tready`, the only check that fails in the run. `s_tready` depends on the tone at the port with no register between, because the specification stalls a first tone that would open a set when the set table is full, and that needs the set lookup. The port clock has one latency for both corners, so the path launches at the slow corner's latest clock arrival and is captured at the fast corner's earliest, 186 ps apart, where the real spread at one corner is about 25 ps; a mode per corner would remove that and was not set up. Two layouts with other clock-tree settings ended at -153 and -438 ps, and a netlist before this session's last buffer and matrix changes met with 79 ps. Taking the stall decision from registers needs a change of the specified stall and its closures and was not done |
| Vectoring descriptor budget | a line card line retraining at N = 512 and CE = 0 beside three vectored lines at 8,192 fills all 8 of the FEQ's descriptors, because its short symbols wait in the canceller behind each set of 24,576 cycles, so the framer finds no free slot (`vec_int_retrain_512_ce0`, a known failure; nothing is dropped or skipped). At CE = 64 the peak is 7. The vectoring plan makes the line card's descriptor FIFO deeper in that case, which was not done |
| Vectoring proofs | the matrix's flush handling (symbols pending and killed, the abort read, closing dones, the empty output) is checked by bound assertions and its unit testbench, whose flush phases use members of 32 to 48 tones, and not by a proof. The buffer has no size parameter, so its arrival order and head offer are bounded at 12 cycles from reset with symbols of up to 8 tones, and its head bound of 36 cycles is checked in simulation only. The update unit's proof covers the downstream reports only, and a sample's eventual exit, which waits on the store, is not proved |
| Vectoring model | the model keeps every outcome the specification allows when changes meet on a row, and adopts the one a read or an output shows, but it does not combine the direct-path outcomes of two lines in the updates that follow, so a test that lets a D write or a clear meet an update reads D back first. The model does not close an open set without members when four sets fill the table and none holds the head, which the buffer does to avoid a hang; no test reaches it. Three meetings are judged at the model's own instant rather than with both outcomes kept: a symbol of an older index arriving while a complete set is taken, a `SYNC_COUNT` commit in the cycles a set may be leaving, and a report sample taken while its sync set may be leaving; no test makes them. The storage windows and the window in which a flushed first member may have been taken are wider than the design's, so they cannot fail a good design but can miss a narrow fault |
| Vectoring sync sets behind an incomplete one | the matrix checker's error, direct-path and busy rules take the skip of a first member from the design, so they cannot catch a fault in the skip decision itself; the top-level tests `vec_skip_behind` and `vec_busy_window` judge it at the ports. The model counts a set as gone only when its first tone is shown, and the specification lets `STATUS.UPDATE_BUSY` rise up to 14 cycles before that, so those two tests judge their `STATUS` polls against their own window from the specification and not against the model |
| CI time | the whole CI run with both blocks takes about 31 minutes on 8 cores, past the half hour it aims at; the coverage chain (models, then the longest Verilator runs) sets it |
| Vectoring header | `sw/gmb_vec_regs.h` and the model's DPI header both define `GMB_VEC_LINES` and the names of the report counters, so one C file cannot include both |
