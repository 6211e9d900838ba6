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
  `rtl/lul_endcap.sv`), with request and response structs as type parameters.
- Age-based hit alignment in SECDED-protected elastic FIFOs, the waiting head
  included and written back when corrected, with drop counters per layer and
  per reason and a loss flag in the next decision word. Crossings that fall an
  orbit behind are closed without an event and counted.
- Road table with staged whole-entry writes, held in three copies with the
  parity checked on the voted entry, two SECDED-protected event buffers
  corrected at the read, an 8-cycle scan of 4 layers x 64 roads, minimum-hit
  and minimum-HT cuts.
- 16-entry candidate pool with SECDED-protected headers corrected at the head,
  busy bits, an ordered waiting list, release at retire and tail drop.
- Two interleaved road slots with a four-cycle recurrence loop. Unit 7's h is
  read from the result buffer in the first multiply cycle of the next step, which
  issues speculatively.
- Exact fixed-point LSTM cell: hardsigmoid and hardtanh without rounding, one
  round-half-even per value, saturating 12-bit cell state.
- Full compare of every step and head score, third pass at a rotated lane
  assignment, bitwise vote, double faults aborted with a flag, committed state
  in TMR. The decision is formed once, from the voted score and the THRESHOLD
  of the head's verdict cycle.
- Two parameter banks of SECDED flop words, CRC-16 checked reload, bank switch
  at the passing check, per-copy decoders and a background scrubber.
- Control state of every unit and the configuration registers in
  `lul_tmr_reg`, with a parity bit per configuration field checked on the voted
  value and the configuration error flag in every word.
- Lost edges of the data roots of the road builder, pool and output queue, and
  of the pool's header and record gates and the output entry gates, detected by
  witness flops or lap bits against voted state. The word is repaired or
  flagged.
- I2C target with a 16-bit register pointer, register file with saturating
  counters and sticky status, and the C register header `sw/lul_regs.h`.
- Clock hierarchy: the free-running clock reaches only the reset and I2C
  synchronizers, the crossing counter, the wake logic, one entry gate per layer
  and the root gates. Every unit has a data root and a root per TMR copy, woken
  by its inputs, work under way, a host access or the shared scrub and refresh
  tick. Leaf gates sit on every register group that loads on an enable, with
  hold multiplexers kept behind every gate.
- Quiet idle: each layer's entry register is gated by its own valid, crossings
  without hits move only the voted crossing counter, and the scrubber and TMR
  refresh run from one shared tick (SCRUB resets to 255).
- Radix-4 Booth rows and carry-save lane groups in the MAC arrays, voted stage
  valids, and verdicts taken only in the cycles the voted schedule expects.

## Use

The test command of the project is

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang, both builds), `elab` (the synthesis
lint with latches refused, both builds), `test` (unit tests and top-level tests on
the event-driven simulator, the cross-check of the SystemVerilog reference model
against the Python model, and the accuracy run of the barrel build), `coverage`
(line and branch coverage of `rtl/` and the cover points under Verilator),
`formal` (SymbiYosys proofs of the TMR register, the FIFOs, the candidate pool,
the fault manager and the sequencer's retire port, bound and retire wait) and
`mutants`. The targets run side by side, each with a fixed number of jobs, each
target's log is written to `build/ci/`, and the wall and CPU time of every
target are printed. `CI_TARGETS` in the environment chooses the targets, and
`upsets-short` (500 upsets per build) runs only when named there. `.ci/run`
installs the Debian and Python packages that CI uses, checks every tool and
calls it. `make synth` synthesizes both builds and needs `PDK_ROOT` to point at
the PDK.

The top-level tests load the parameter banks and the road table by a testbench
back door, which leaves the block in the state of a front-door load and its
passing check. The slow-control, reload, power and gate-level tests and one
random test per build (`random_traffic_front`) load over I2C, and
`backdoor_load_equal` compares the end states of the two loads. Idle hit lines
carry random values in every test unless `+STEADY_LINES` is given, which only
the judged windows of the power run pass.

The following targets run outside CI because of their length: `make upsets`
(the full campaign of 5,000 upsets per build), `make upsets-short`,
`make accuracy-endcap`, `make tests-vl` and `make units` (the tests under
Verilator), `make power` (energy and idle power of both builds on the
synthesized netlist, described in the power estimate document),
`make power-routed-BUILD` (the same on the routed netlist with its extracted
wires and clock tree), `make pnr` (layout of both builds under the OpenROAD
flow scripts, with routed timing at the slow and fast corners) and
`make signoff` (the netlist checks below). The simulator, synthesis, router and
equivalence-checker commands are in `tools/`, whose README gives the tool
versions and explains the race warnings of the synthesis lint.

`make coverage` runs the top-level tests of `dv/coverage/tests.list` under
Verilator and fails on a failed test, on a cover point that no test hits, and
when the line or branch coverage of `rtl/` falls below 90% in either build. The
figures are read from the summary of `verilator_coverage`. Exclusions are
coverage pragmas around the assertion sections of `rtl/` and
`dv/coverage/coverage.vlt`, each with its reason, and are described in the test
plan (section 3), with the cover points in section 2.

`make upsets` runs the single-bit upset campaign. The flip-flop and latch bits
are taken from the RTL at every run with Yosys and slang, and the site table is
checked in both simulators before the campaign runs on the event-driven
simulator in `UPSET_CHUNKS` chunks per build, `UPSET_JOBS` at a time. Every upset is
forced from the testbench under traffic and judged against the reference model.
Every flop and latch bit is drawn, and the test plan (section 1.5) gives the
outcomes and the two criteria, which judge `make upsets-short` as well. The
target fails when a criterion is missed or a chunk does not finish, and the
report is written to `build/upset/report.txt`.

`make pnr` lays out each build as one whole block, not unit by unit. It takes
the synthesized netlist through the stock flow scripts from one configuration
(`pnr/config.mk`) and the constraints of synthesis (`syn/lul.sdc`), times the
routed netlist at both corners (`pnr/signoff.tcl`) and fails on a router DRC
violation, an unrouted net, a negative slack, a slew, capacitance or fanout
violation, a missing figure, a port without minimum and maximum delays, a macro
without its halo or power grid, or a lost TMR or datapath copy
(`pnr/report.py`). Two scripts of the flow place the pool macros
(`pnr/macro_place.tcl`) and give their tied pins tie cells and their read
outputs buffers of their own (`pnr/macro_pins.tcl`). The results of a build are kept in
`build/pnr/BUILD/results/`. `make power-routed-BUILD` repeats the power run on
the routed netlist of a finished layout. The layout is described in
`doc/layout.rst`.

`make equivalence-BUILD` proves the synthesized netlist of a build equal to its RTL
and the routed netlist equal to the synthesized one, flop by flop, which
together carry the routed netlist to the RTL. `make gls-BUILD` runs the test
`throughput` on the synthesized netlist from unknown values with the kit's cell
models and fails on any unknown control output after reset. `make
gls-upsets-BUILD` repeats the upset tests `upset_tmr`, `upset_param_scrub` and
`gls_weight_upset` on the routed netlist (`ROUTED_NETLIST_BUILD`, by default the
one of `make pnr`). `make signoff` runs all of them for both builds. Section 7 of
the test plan gives what they check.

The specification is `doc/interface.rst`. The design is described in
`doc/architecture.rst`, the review findings with their tests are in
`doc/design_review.rst`, the tests, coverage and proofs are in
`doc/test_plan.rst`, and the power estimate is in `doc/power.rst`.

## Measured results

The figures below were measured by the make targets named beside them, on this
tree except where a row names an earlier tree. "Before the protection change"
is the tree before the voted configuration registers, the single decision and
the lost-edge checks. "Before the power changes" is the tree before the root
gates, the entry registers and the carry-save lane groups. "Before the gating"
is the tree before the leaf clock gates and the third-review fixes. The routed
rows come from the layouts of the layout document (section 4), which ran with
the scripts of `pnr/` at commit b2eb44c on the RTL of this tree. The later
change of the pin script `pnr/macro_pins.tcl` (commit 298fb8f) was not laid
out.

| Figure | Barrel | End-cap | Target | Make target |
|---|---|---|---|---|
| Single 32-hit road latency, hits in cycle 0 / 1 of the crossing | 388 / 387 cycles (4.85 us) | 646 / 645 cycles (8.08 us) | 416 / 672 cycles | `make tests` (test `latency`) |
| 32-hit roads offered, and words leaving, per s | 303,030, 302,467 | 151,515, 151,001 | 300,000 / 150,000 per s | `make tests` (test `throughput`) |
| Scores within 2/256 of the float model, 20,000 roads (end-cap before the gating) | 99.990% | 99.990% | 99% | `make accuracy`, `make accuracy-endcap` |
| Decisions agreeing with the float model (end-cap before the gating) | 99.985% | 99.985% | 99.5% | `make accuracy`, `make accuracy-endcap` |
| Cells, flops, clock gates, area | 367,840, 40,668, 1,250, 5.33 mm2 | 325,317, 39,271, 1,211, 4.86 mm2 | | `make synth` |
| Worst setup slack at 80 MHz, slow corner, layout estimate / netlist view (wire loads by fan-out, no repair) | +0.065 / -0.566 ns (15 endpoints) | +0.104 / -0.282 ns (26 endpoints) | 0 ns | `make synth` |
| Flops and clock gates on the free-running clock | 50, 99 | 50, 90 | | `make synth` |
| Kept TMR copy flops, flops merged across copies, gates shared by two copies | 9,231 of 9,231, 0, 0 | 9,162 of 9,162, 0, 0 | all, 0, 0 | `make synth` |
| Routed layout: unrouted nets, router DRC violations | 0, 0 | 0, 0 | 0, 0 | `make pnr` |
| Routed setup slack slow / fast, hold slack slow / fast | +0.744 / +5.236 ns, +0.168 / +0.191 ns | +0.005 / +5.032 ns, +0.314 / +0.183 ns | >= 0 | `make pnr` |
| Routed pins over the maximum slew, over the maximum capacitance, worst fanout slack | 0, 0, 0 | 0, 0, 0 | 0, 0, >= 0 | `make pnr` |
| Synthesized netlist equal to the RTL, routed netlist equal to the synthesized one | proved, proved | proved, proved | proved | `make equivalence-BUILD` |
| `throughput` on the synthesized netlist from unknown values, control outputs known after reset | passed | passed | pass | `make gls-BUILD` |
| `upset_tmr`, `upset_param_scrub`, `gls_weight_upset` on the routed netlist | 3 of 3 passed | 3 of 3 passed | pass | `make gls-upsets-BUILD` |
| Top-level tests, both builds, event-driven simulator | 189 listed, 185 passed, 4 known (`root_gate_upset`, `straw_window_upset`) | | | `make tests` |
| Line and branch coverage of `rtl/`, cover points hit over both builds | 97.6%, 90.8%, 29 of 29 | 97.1%, 90.7% | 90%, 90%, 29 of 29 | `make coverage` (test plan, section 3.2) |
| Formal proofs (unbounded) | 12 of 12 pass | | all | `make formal` |
| Mutants killed or proved equivalent (deliberate test bugs) | 30 of 30 (29 killed, M39 proved equivalent) | | 30 of 30 | `make mutants` |
| Of 5,000 single-bit upsets per build, ending correct, and with a silent wrong word | 99.96%, 0.02% (1) | 99.84%, 0.04% (2) | 99%, at most 0.2% | `make upsets` |
| Energy per 32-hit road, back to back, synthesized netlist, typical / slow corner (before the protection change and the second data root) | 116.5 / 93.3 nJ | 122.8 / 98.7 nJ | 50 nJ (barrel, routed) | `make power` |
| Idle power, synthesized netlist, typical corner, steady / random hit lines (same tree) | 0.812 / 0.831 mW | - / 0.836 mW | 0.4 mW (routed) | `make power-barrel`, `make power` |
| MAC array alone, per issue, synthesized, typical corner: carry-save lane groups / former product registers | 142.3 / 184.0 pJ | | | `make power-unit-mac_array` |
| Energy per road and idle power, routed netlist (before the power changes) | 272.4 nJ, 21.84 mW | 354.4 nJ, 23.27 mW | 50 nJ (barrel), 0.4 mW | `make power-routed` |
| `make ci` wall time, 8 cores, and the time of each target | test plan, section 5.4 | | 30 min | `make ci` (by `.ci/run`) |

## Known issues

- Energy and idle power miss their limits. On the synthesized netlist of the
  tree before the fault manager's second data root, the barrel build takes
  116.5 nJ per road (limit 50 nJ) at the typical corner, of which the MAC arrays
  take 70.7 nJ against their budget of 21 nJ, the activation units 12.4 nJ
  (budget 4), the parameter store 10.9 nJ (6), the road builder and pool 8.4 nJ
  (2), the fault manager 6.9 nJ (3), the sequencer and control 3.6 nJ (1), the
  ingest 2.5 nJ (3) and the top level 1.0 nJ (4). The clock tree is not part of
  that netlist. The budget per unit is in the architecture (section 6.5). Idle
  power on the same netlist is 0.812 mW with steady hit lines and 0.831 mW with
  random ones (limit 0.4 mW), of which the ingest takes 0.466 mW. Each of the 50
  flops on the free clock draws about 5 uW at its clock pin and the 96 gates on
  the free clock 0.14 mW together, so these sinks alone come near the limit.
  No power run was made on the routed netlist of this tree, so the
  routed figures, against which the limits are set, were not measured. The
  Booth rows and carry-save lane groups cut the MAC array from 184.0 pJ to
  142.3 pJ per issue (`make power-unit-mac_array`). The rest of the gap is not
  closed.
- The end-cap layout meets setup at the slow corner by 5 ps (`make pnr`). The
  layouts were checked by the router's DRC only, without the kit's KLayout
  deck, LVS or a derated extraction, and both corners use one typical
  extraction. The netlist view of synthesis misses 80 MHz by 0.566 ns (barrel)
  and 0.282 ns (end-cap) on a few endpoints (`make synth`), which the layout's
  repair closes. The routed netlist is proved equal to the RTL only through the
  synthesized netlist, with the checker's control rule off (test plan, section
  7.3).
- A lost edge of the register file's data root drops the counter increments
  of that edge, so a counter such as CANDIDATES ends one short without a flag
  (`root_gate_upset`, listed as known). A lost edge needs an upset of the
  root's latch that holds it closed across a rising edge.
- Single upsets of the straws and window bounds that the road builder holds for
  the window compare of its write-out change a road's word without a flag. The
  full campaign (`make upsets`) found one such word in the barrel build and two
  in the end-cap build, each with one hit less, within the limit of 0.2%. The
  test `straw_window_upset` flips such bits on purpose and is listed as known,
  and with a bit of a bound or of the step it also shows a word below MIN_HITS
  and a flipped decision. These registers have no protection (architecture,
  section 2.2).
- Of the flagged upsets of the campaign, the parameter error bit of a MAC
  array's multiply stage (`mul_param_error_q`) aborts the road with param_error
  in one datapath copy, and the entry valid of an ingest layer (`entry_valid_q`)
  adds a phantom entry, after which the next word carries the loss flag. Every
  draw of these bits ended flagged (3 and 4 draws).
- The campaign resets the block only at the start of a chunk and after a probe
  that is not clean, so a masked upset of a TMR copy that loads only on a write
  or the refresh can stay until the refresh, up to about 12 windows later. No
  non-correct upset of this run followed such an upset on its own road. The
  chunk simulations' exit status is not read (their result lines and end line
  are), and only 12 of the 64 roads are configured, so most upsets of the road
  table hit entries that no traffic uses.
- The decision is compared against THRESHOLD once, after the vote, in logic
  that has no second copy, so a transient in that compare is not detected.
- A lost data-root edge of the road builder discards every event it holds and
  aborts every road then being written out, with flags, also where the edge
  harmed none of them. An upset of a witness flop of the builder or the pool
  gives such a flagged abort without a lost edge. A header repair of the pool
  that itself loses its edge after a new candidate started writes the wrong
  entry (two upsets).
- `make ci` misses the half hour of the requirements (test plan, section 5.4).
- CI runs the unit tests and most top-level tests on the event-driven
  simulator only; `make units` and `make tests-vl` run them under Verilator
  outside CI and were not run in full on this tree. The test `single_flop_gates`
  passes on both simulators.
- A waiting pool header is corrected only when it reaches the head, and an
  event-buffer word only where it is read, without a write-back. Two upsets of
  one such word while it waits abort the road or discard the event, with a
  flag. The pool proof injects no upsets, so the rewrite of a head with a
  single error is checked by simulation only.
- The sequencer's step bound is proved unbounded for a lone road only. With
  both slots loading, and for the number of steps per road
  (`sequencer_bound_two`, `sequencer_layers`), the proofs stayed undecided, and
  those bounds are checked by assertions in the engine unit test alone. The
  retire wait of a finished road is proved with both slots loading. The
  fault-manager proof does not state that a third result equal to a first one
  is committed, and the sequencer proofs do not state which layers a road
  steps; mutants M25, M21 and M23 pass those proofs and are killed by the
  engine unit test.
- Coverage counts the `if (...) return` arms that Verilator 5.052 never marks
  as taken and the hold arms that only a gate-latch upset reaches, so these
  count against the figures. A failed test writes no coverage data.
- The free-running clock also reaches the bunch-reset entry register's copy
  gates and the sequencer slots' own copy roots and wake flops, beside the
  sinks listed in the architecture (`make synth`: 50 flops and 99 clock gates
  on the free clock in the barrel build).
- A held road-table write was checked at the throughput target
  (`road_write_under_traffic`, no drop and no lapped crossing). Under full
  traffic only the counters of four writes at the default orbit were checked.
- Registers without protection are listed in the architecture (section 4).
- The end-cap build cannot outvote a permanent fault that the rotation does not
  move (activation unit, final un-rotation multiplexer). A stuck carry-save
  register of a lane group in the end-cap build aborts every road as
  uncorrectable (test `stuck_lane`).
- The synthesis lint reports about 140 races per build (`make elab`) where flops on
  a gated clock read flops of the same edge. The clock gate is black-boxed in
  that lint. With the gate's latch visible it reports none (`tools/README.rst`).
- A surviving mutant is proved equal to its original with Yosys's equivalence
  commands, not with eqy, which split the activation unit into 10,507
  partitions and did not finish in 15 minutes.
