# Gambrel-EQ

Gambrel-EQ is a VDSL2 receive equalizer written in SystemVerilog. It takes
16-bit AFE samples, shortens the channel with a time-domain equalizer (TEQ),
frames the symbols for an external FFT engine, and equalizes the returned
tones one tap per tone (FEQ) before they go to the demapper with their slicer
error. It comes in a one-line CPE build and a four-line line-card build, both
at 388.608 MHz on ASAP7.

```
              +------------------------------ gmb_eq_core -------------------------------+
  AFE ------->| input FIFO -> framer timing -> TEQ filter -> framer buffer -> read side --|--> FFT engine
              |               (sample tags)    (2 banks)     (whole symbols)   |         |
              |                                                  descriptors   v         |
  FFT engine->|------------------------------------------------> FEQ: match, coefficient,|--> demapper
              |                                                  gain, rotor, slicer     |
  APB ------->| control: registers, table windows, interrupts, timing records           |--> irq, VCXO
              +--------------------------------------------------------------------------+
```

## Features

| Feature | State |
|---|---|
| CPE build (1 line, 2 samples per AFE beat, N up to 16,384) and line-card build (4 lines, N up to 8,192) from one source | built |
| Framer: FFT sizes 512 to the build's largest, cyclic extension 0 to 1,280, symbol offset, slip and stuff, shadowed frame configuration, sample tags with sequence, generation and TEQ epoch | built |
| Framer buffer: whole-symbol admission and drop with counters, commit order across lines, reference symbol per line | built |
| TEQ filter: 32 taps, two banks per line switched only at a period start, 8 or 16 pipelined multipliers | built |
| FEQ data path: one tone every two cycles, coefficient with per-tone shift, per-loading gain, rotor, slicer for 0 to 15 bits, descriptor matching with recovery from return-stream faults, timing records | built |
| Control: APB4 registers, table windows with bounded wait, two-word snapshot and staging, per-line soft reset, interrupts, C register header | built |
| FEQ adaptation (decision-directed LMS), error power and training average | not yet built |
| Correlator, binary32 eigen-solver and TEQ training sequence | floating-point units and job queue built, engine not yet built |
| Pilot tracker and timing loop | Goertzel engine built, loop not yet built |

The interface, registers and numerics are specified in `doc/interface.rst`.
The unit documents in `doc/` explain the design.

## Using it

| Command | What it does |
|---|---|
| `make lint elab test` | the CI checks: lint of both builds, elaboration by synthesis, unit and top-level tests |
| `make synth` | full-size synthesis of both builds at the slow corner |
| `make unit-NAME` | one unit testbench (`common`, `fpu`, `goertzel`) |
| `make mutants` | deliberate RTL faults, each run against its test on a copy |

The test command is `make lint elab test`. `.ci/run` installs what the
machine lacks and runs it. The tools that run each step, and their versions,
are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Implementation noise below signal, worst loaded tone, CPE (N = 512 to 16,384) | at least 60 dB at every size | 66.7 dB (N = 16,384) to 69.6 dB | `make noise` |
| Implementation noise below signal, worst loaded tone, line card (N = 512 to 8,192) | at least 60 dB at every size | 69.0 dB (N = 4,096) to 75.3 dB | `make noise` |
| Clock, CPE, slow corner, synthesis estimate with layout loads | 388.608 MHz (2,573 ps) | met, 26 ps to spare, 53,756 cells | `make synth` |
| Clock, line card, slow corner, synthesis estimate with layout loads | 388.608 MHz (2,573 ps) | met, 49 ps to spare, 95,889 cells | `make synth` |
| Clock, netlist before buffering (no wires, no fanout repair) | 2,573 ps | worst slack -246 ps (CPE), -436 ps (line card) | `make synth` |
| Mutant table, main-path share | every mutant killed or waived with a reason, at most two waived | 18 of 20 killed, 2 waived | `make mutants` |

The netlist figures before buffering come from high-fanout nets: the operand
registers of the FEQ's 17x18 multipliers and, in the line card, the address
of the 32 framer-buffer macros. The synthesis estimate includes the buffers
that layout adds. Layout has not been run.

## Known issues

| Item | State |
|---|---|
| FEQ adaptation, error power and training average | not in this release |
| Correlator, eigen-solver engine, job queue at the top level and the training sequence | floating-point units and queue built and tested alone, engine not built |
| Pilot tracker loop, VCXO drive, slip and stuff requests, rotor slope | Goertzel engine built and tested alone, loop not built, so the slope comes from the `SLOPE` register |
| Shortening SNR against SciPy, solver cycle budget, lock time and phase error | not measured, the units are not built |
| Layout (`make pnr`), equivalence of the routed netlist, gate-level test from X | not run |
| Coverage and formal targets | not set up |
| Raw netlist slack before buffering | negative on high-fanout nets (see above), met only by the synthesis estimate |
| A TEQ bank write to the bank of a line just disabled | accepted at once while up to 18 of the line's samples are still in the TEQ pipeline, which can filter them with a half-written bank; those samples mostly belong to a symbol that is abandoned anyway |
| Synthesis warnings | reads that can pass the end of an array where a line index of one bit meets a one-line build, and in the record FIFO of depth 12; the indexes never reach those entries |
