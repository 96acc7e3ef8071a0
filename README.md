# Gambrel-EQ

Gambrel-EQ is a VDSL2 receive equalizer written in SystemVerilog. It takes
16-bit AFE samples, shortens the channel with a time-domain equalizer (TEQ),
frames the symbols for an external FFT engine, and equalizes the returned
tones one tap per tone (FEQ) before they go to the demapper with their slicer
error. The TEQ is trained on chip from correlations by a binary32
eigen-solver, and a Goertzel pilot tracker keeps the sampling clock locked. It
comes in a one-line CPE build and a four-line line-card build, both at
388.608 MHz on ASAP7.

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
  APB ------->| control: registers, table windows, interrupts, timing records, sequencer |--> irq, VCXO
              +---------------------------------------------------------------------------+
```

## Features

| Feature | State |
|---|---|
| CPE build (1 line, 2 samples per AFE beat, N up to 16,384) and line-card build (4 lines, N up to 8,192) from one source | built, tested at the top level |
| Framer: FFT sizes 512 to the build's largest, cyclic extension 0 to 1,280, symbol offset, slip and stuff, shadowed frame configuration, sample tags with sequence, generation and TEQ epoch | built, tested at the top level |
| Framer buffer: whole-symbol admission and drop with counters, commit order across lines, reference symbol per line | built, tested at the top level |
| TEQ filter: 32 taps, two banks per line switched only at a period start, 8 or 16 pipelined multipliers, staged solver taps committed in one cycle | built, tested at the top level |
| FEQ data path: one tone every two cycles, coefficient with per-tone shift, per-loading gain, rotor, slicer for 0 to 15 bits, descriptor matching with recovery from return-stream faults, timing records | built, tested at the top level |
| FEQ adaptation and training: decision-directed LMS, error power over 2^E symbols, training average over 2^A symbols of a named TEQ epoch, initial coefficients through a pipelined reciprocal | built, tested at the top level |
| Correlator: ryy, cross-correlation and rxx over 40 lags per pass, 48-bit saturating sums, hold on slips and stuffs during a pass | built, tested at the top level |
| Eigen-solver: binary32 with four multiply and four add lanes, divider and square root, Cholesky with the pivot test on the unloaded Ryy, shifted inverse iteration with bounded retry, best delay, 18-bit taps, four-entry job queue | built, tested bit for bit in its own testbench and at the top level |
| TEQ training sequence per line: lock, correlation, solver job, bank switch with the offset of the chosen delay | built, tested at the top level |
| Pilot tracker: Goertzel bins, phase detector, acquisition, capture, wide and narrow PI gears, VCXO word, slip and stuff requests, rotor slope, lock | built, tested bit for bit in its own testbench and at the top level |
| Control: APB4 registers, table windows with bounded wait, two-word snapshot and staging, per-line soft reset, interrupts, C register header | built, tested at the top level |

The interface, registers and numerics are specified in `doc/interface.rst`.
The unit documents in `doc/` explain the design, `doc/testplan.rst` lists the
tests and `doc/design_review.rst` the review findings with their tests.

## Using it

| Command | What it does |
|---|---|
| `make lint elab test` | the CI checks: lint of both builds, elaboration by synthesis, the model's selftests, unit and top-level tests |
| `make mutants` | deliberate RTL faults from `dv/mutants/table.tsv`, each run on a copy against its test (also in CI) |
| `make synth` | full-size synthesis of both builds at the slow corner |
| `make noise` | implementation noise per FFT size |
| `make accuracy` | the solver model against SciPy on 200 synthesized loops |
| `make lock` | lock time and phase error of the pilot loop on the model |
| `make coverage`, `make formal` | line and branch coverage in Verilator, SymbiYosys proofs |
| `make unit-NAME` | one unit testbench (`common`, `fpu`, `slv`, `goertzel`, `trk`) |

The test command is `make lint elab test`. `.ci/run` installs what the
machine lacks and runs it, then the mutant table. The tools that run each
step, and their versions, are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Implementation noise below signal, worst loaded tone, CPE, N = 512 to 16,384, loaded coefficients | at least 60 dB at every size | 66.7 dB (N = 16,384) to 69.6 dB | `make noise` |
| Same, line card, N = 512 to 8,192 | at least 60 dB at every size | 69.0 dB (N = 4,096) to 75.3 dB | `make noise` |
| Same, coefficients trained by the FEQ, then adapting, both builds | at least 60 dB at every size | 67.8 dB (N = 1,024 and 16,384, adapting) to 71.7 dB | `make noise` |
| Shortening SNR of the solver model against SciPy's double-precision solution, 200 loops at 8, 16 and 32 taps and windows of 16 to 128 | within 0.5 dB | 199 of 200 within, worst 0.512 dB (loop 126, 8 taps, window 108) | `make accuracy` |
| Solver cycles per delay candidate, 32 taps, window 128, 24 iterations, on the RTL | at most 2,000,000 | 677,722 | `make unit-slv` |
| Lock at ±100 ppm, 30 dB pilot SNR, N = 16,384, CE 0 and 1,280, 64 runs of the tracker model | within 100 symbols | 64 symbols in every run | `make lock` |
| RMS sampling-phase error after lock, same runs | under 0.01 sample | 0.0029 to 0.0104, 2 of 64 runs above (CE = 0) | `make lock` |
| Lock and phase error in the block, ±100 ppm, N = 4,096, both builds | within 100 symbols, under 0.01 sample | 64 symbols, 0.0031 to 0.0091 sample | `make test` (`track`) |
| Clock, CPE, slow corner, synthesis estimate with layout loads | 388.608 MHz (2,573 ps) | met, 45 ps to spare, 337,181 cells | `make synth` |
| Clock, line card, slow corner, synthesis estimate with layout loads | 388.608 MHz (2,573 ps) | met, 86 ps to spare, 475,471 cells | `make synth` |
| Clock, netlist before buffering (no wires, no fanout repair) | 2,573 ps | worst slack -281 ps (CPE), -267 ps (line card) | `make synth` |
| Line and branch coverage of the RTL over the top-level tests | 90% | 97.7% of lines, 96.6% of branches (tracker alone 88.9% of branches) | `make coverage` |
| Mutant table | every row killed, proved equivalent, or waived with a reason (at most two) | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |

The lock and phase figures at N = 16,384 come from the tracker's bit-exact
model, which the tracker's unit testbench shows equal to the RTL. The netlist
figures before buffering come from high-fanout nets (multiplier operands in
the FEQ and the tracker, the TEQ accumulator's carry chain). The synthesis
estimate includes the buffers that layout adds. Layout has not been run.

## Known issues

| Item | State |
|---|---|
| Solver accuracy | one loop of 200 misses the 0.5 dB target by 0.012 dB (the model picks another delay than SciPy); 18 of 2,022 eigenpairs end over 0.5 dB above the smallest eigenvalue, in the double-precision path too, because 24 iterations do not separate close eigenvalue clusters |
| Phase error after lock | 2 of 64 model runs at CE = 0 reach 0.0104 sample, above the 0.01 target, from the fixed offset of the averaged reference |
| Training sequence and pilot lock | the sequencer's lock step and the restart of correlation on loss of lock are built but no test drives them, and the reference model has no lock step; a lock pulse from a symbol before a soft reset or frame change can set control's lock flag again after it was cleared |
| Tracker request expiry and sample drops | built, but no test fills the tracker's queue or makes control drop a tracker request, and the tracker model does not yet follow the expiry rule |
| Full line training | the sequencer covers the TEQ steps; FEQ averaging, the reference symbol and the switch to data mode are separate firmware steps |
| Mutant table balance | 12 of the 30 rows are in control logic, short of half |
| Coverage | outside CI; the tracker's branches reach 88.9% (loop paths and gear registers that no test drives), and the solver's floating-point special cases, failed delays and the sequencer's lock wait and restart are not reached |
| Formal | four proof sets outside CI, all proved; the framer buffer's write side and the FEQ tone framing after a match are not proved, and the control proof's solver and sequencer refusal properties have no SVA twin in the simulation checker yet |
| Layout (`make pnr`), equivalence of the routed netlist, gate-level test from X | not run |
| Raw netlist slack before buffering | negative on high-fanout nets (see above), met only by the synthesis estimate |
| A TEQ bank write to the bank of a line just disabled | accepted at once while up to 18 of the line's samples are still in the TEQ pipeline, which can filter them with a half-written bank; those samples mostly belong to a symbol that is abandoned anyway |
