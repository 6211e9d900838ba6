# Lullaby-LSTM

Lullaby-LSTM is a radiation-tolerant electron-identification engine for a
straw-tracker sector, written in SystemVerilog for IHP SG13G2 at 80 MHz. It aligns
hits from 32 layers, builds candidates from 64 programmable roads and scores each
candidate with an 8-unit LSTM with hardsigmoid gates on 48 multiply-accumulate
lanes. The barrel build duplicates the datapath and compares the copies after
every step. The end-cap build has one datapath and computes each step twice with
the lanes rotated. A mismatch starts a third pass and a two-of-three vote.

```
 layer hits x32 --> ingest ------> road builder ---> candidate pool ---> sequencer --+
 bunch_reset ----->  FIFOs, SECDED  64 roads,         16 entries,         2 slots,    |
                     aligner        2 event buffers   out-of-order free   3rd pass    |
                                                                                      v
                                 parameter store ---> MAC array, activation (x copies)
                                 2 banks, CRC                                         |
                                                                                      v
 decision words <-- output queue <-- fault manager: compare, vote, TMR state <--------+
 I2C <-----------> I2C target <---> register file: configuration, counters, road table
```

## Features

- One RTL for both builds, chosen by `lul_pkg::lul_cfg_t` (`rtl/lul_barrel.sv`,
  `rtl/lul_endcap.sv`).
- Age-based hit alignment in SECDED-protected elastic FIFOs, with drop counters
  per layer and per reason and a loss flag in the next decision word.
- Road table with staged whole-entry writes, two event buffers, an 8-cycle scan
  of 4 layers x 64 roads, minimum-hit and minimum-HT cuts.
- 16-entry candidate pool with busy bits, an ordered waiting list, release at
  retire and tail drop.
- Two interleaved road slots with a four-cycle recurrence loop, unit 7 forwarded
  into the lane registers and the next step issued speculatively.
- Exact fixed-point LSTM cell: hardsigmoid and hardtanh without rounding, one
  round-half-even per value, saturating 12-bit cell state.
- Full compare of every step and head, third pass at a rotated lane assignment,
  bitwise vote, double faults aborted with a flag, committed state in TMR.
- Two parameter banks of SECDED flop words, CRC-16 checked reload, bank switch
  at the passing check, per-copy decoders.
- I2C target with a 16-bit register pointer, register file with saturating
  counters and sticky status.

## Use

The test command of the project is

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang, both builds), `elab` (the synthesis
lint with latches refused, both builds), `test` (unit tests on both simulators,
the cross-check of the SystemVerilog reference model against the Python model,
the top-level tests on the event-driven simulator and on Verilator, and the
accuracy run of the barrel build) and `mutants`. `.ci/run` installs the
Python packages of the accuracy flow and calls it. `make synth` synthesizes both
builds and needs `PDK_ROOT` to point at the PDK. Two targets run outside CI
because of their length: `make accuracy-endcap`, the accuracy run of the
end-cap build, and `make power`, the power estimate of both builds on the
synthesized netlist, which the power estimate document describes. The simulator and synthesis commands are in `tools/`, whose README gives
the tool versions.

`make upsets` runs the single-bit upset campaign, 5,000 upsets on each build.
The flip-flop and latch bits are taken from the RTL at every run with Yosys and
slang, and the site table is checked in both simulators before the campaign runs
on the event-driven simulator in `UPSET_CHUNKS` chunks per build, `JOBS` at a
time. Every upset is forced from the testbench under traffic and judged against
the reference model. The target fails when a criterion is missed or a chunk does
not finish, and the report is written to `build/upset/report.txt`.

The specification is `doc/interface.rst`. The design is described in
`doc/architecture.rst`, and the review findings with their tests are in
`doc/design_review.rst`.

## Measured results

The figures below were measured on this tree by the make targets named beside
them.

| Figure | Barrel | End-cap | Target | Make target |
|---|---|---|---|---|
| Single 32-hit road latency | 386 cycles (4.83 us) | 644 cycles (8.05 us) | 416 / 672 cycles | `make tests` (test `latency`) |
| Back-to-back 32-hit roads | 313,143 per s | 157,664 per s | 300,000 / 150,000 per s | `make tests` (test `throughput`) |
| Scores within 2/256 of the float model, 20,000 roads | 99.990% | 99.990% | 99% | `make accuracy`, `make accuracy-endcap` |
| Decisions agreeing with the float model | 99.985% | 99.985% | 99.5% | `make accuracy`, `make accuracy-endcap` |
| Worst setup slack at 80 MHz, slow corner, layout estimate | +0.046 ns | +0.066 ns | 0 ns | `make synth` |
| Worst setup slack, netlist with wire loads by fan-out | -2.808 ns | -2.411 ns | 0 ns | `make synth` |
| Failing endpoints in that netlist view | 1,641 of 48,611 | 2,896 of 46,727 | 0 | `make synth` |
| Cells, flops, area | 292,399, 33,836, 4.30 mm2 | 256,356, 31,977, 3.88 mm2 | | `make synth` |
| RAM macros (candidate pool only) | 2 | 2 | 2 | `make synth` |
| Power after reset, slow corner, synthesized netlist | 67.3 mW | 65.9 mW | 0.4 mW (idle) | `make power-reset-barrel`, `make power-reset-endcap` |
| Energy per 32-hit road, back to back | not measured, at least 218 nJ | not measured, at least 424 nJ | 50 nJ (barrel) | bound from the figure above |
| Kept TMR copy flops, flops merged across copies | 2,139 of 2,139, 0 | 2,139 of 2,139 | all, 0 | `make synth` |
| Top-level tests, both builds | 41 passed, 0 failed | | | `make tests`, `make tests-vl` |
| Mutants killed (27) or proved equivalent (3) | 30 of 30 | | 30 of 30 | `make mutants` |
| Single-bit upsets ending with every word correct | 4,078 (97.21%) of 4,195 | 4,526 (97.00%) of 4,666 | 99% | `make upsets` |
| Single-bit upsets ending with a silent wrong word | 46 (1.10%) | 51 (1.09%) | at most 0.2% | `make upsets` |
| Flop and latch bits drawn, bits left out (road table, configuration) | 32,758, 1,477 | 30,729, 1,477 | | `make upsets` |

## Known issues

- The netlist timing view (ideal clocks, wire loads by fan-out, no repair)
  misses 80 MHz by 2.81 ns (barrel) and 2.41 ns (end-cap) in the cell-update
  stage of the activation unit, and by up to 1.8 ns in the ingest input path,
  the road builder, the sequencer and the fault manager. Synthesis's layout
  estimate meets the clock in both builds. Post-layout timing has not been run.
- The registered FIFO head of the ingest is a plain copy without check bits.
  An upset there is not corrected, and a head that waits alone is reloaded from
  its SECDED word every cycle.
- The directed upsets per register class, the scrubber and the parity checks on
  configuration registers are not built. The `config_error` flag of the
  decision word is always zero.
- The upset campaign misses both criteria on both builds. Most silent wrong
  words follow an upset of an ingest FIFO pointer or count (`lul_fifo`,
  `drain_q`), which carry no protection. The layer then loses a hit in every
  later event, mostly without the loss flag, until reset. The waiting list of
  the candidate pool, the emit and scan registers of the road builder and the
  event buffer give further silent, missing or unflagged extra words. Because
  the scrubber is missing, a second upset in a parameter word is a double error
  that aborts every road until reset.
- The campaign probes the block only after a bad window, so damage that shows
  in no word of its own window is charged to a later upset. The report names
  the earlier upsets whose windows raised a design assertion. Such an assertion
  can fire every cycle until the next reset (the parity check of the staged road
  write, the FIFO pointer checks), which slows the simulation of that chunk.
- The campaign of 5,000 upsets per build did not finish on the shared machine
  in the time it had. 4,195 (barrel) and 4,666 (end-cap) upsets were judged,
  and both criteria are missed whatever the rest would give. One upset of the
  waiting list of the candidate pool (barrel, upset 4441) put unknown values
  into the sequencer, and its window never ended. The simulator needs about
  0.65 s of CPU time per upset, so `make upsets` would take about 15 minutes on
  eight free cores against the target of 10. None of the draws fell on one of
  the 7 (barrel) or 5 (end-cap) clock-gate latch bits.
- No layout has been run, so the routed netlist is not checked for kept TMR
  copies and separate datapath copies, and no upset is repeated on it.
- A permanently stuck lane is tested only in the engine unit test, with a
  behavioural datapath. No top-level test forces a lane of the real MAC array.
- Control state outside the sequencer, the committed state, the crossing
  counter and the bank pointer is not yet held in `lul_tmr_reg`.
- The end-cap build cannot outvote a permanent fault that the rotation does not
  move (activation unit, final un-rotation multiplexer).
- If the road builder stalls for about one orbit, the crossing counter laps the
  closed pointer and the acceptance rules have no defined outcome.
- `make power` did not finish on this tree. With its dump open, the gate-level
  run of each build had not reached the idle window after 40 minutes on the
  shared machine (11 minutes of CPU time) and was stopped. Power was measured on a 500-cycle window after reset instead,
  at 67.3 mW (barrel) and 65.9 mW (end-cap) against the idle limit of 0.4 mW.
  The energy per road is not measured, and the power after reset alone puts it
  over 218 nJ (barrel) against 50 nJ. The ingest FIFO entries (9,984 flops,
  34.7 mW) and the other register groups clocked every cycle through hold
  multiplexers cause the miss. The proposed gates are listed in the power
  estimate.
- Automatic clock gating in synthesis, tried on a copy of the flow, inserted no
  gate, because the enables it considered are late or untimed.
- The end-cap accuracy run took 64 minutes on the shared machine and is not
  part of CI (`make accuracy-endcap`).
- The synthesis report no longer gives cells and endpoint slacks by unit.
- Coverage and formal targets are not run.
