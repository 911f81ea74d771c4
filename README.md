# Limerick-GNSS baseband

Limerick-GNSS is the digital core of a four-antenna GPS C/A and GLONASS L1OF receiver for launch-vehicle avionics.
It is written in SystemVerilog for IHP SG13G2 at one 80 MHz clock.
The specification is the Limerick-GNSS interface specification in `doc/`, and the tools behind each step are listed in `tools/`.

```
 fe[0..3] --> lmk_dfe x4 --> GPS ring, GLONASS ring (x4) ==8 ring buses==> lmk_corr x12 --dumps--> lmk_loop ---rate commits---+
   ^  gain                            |                        ^    |   ^                 |        +-> lmk_bsync --mode commits-+
   +----------------------------------+                        |    |   +-- code windows --+-- lmk_cgen                        |
                                      v                        |    +--latches--> lmk_tbase        |                           |
                                  lmk_snap --> 2 SRAM macros --> lmk_acq (128 lags) ----------------+                           |
                                                                                                                                v
                  lmk_sched: SECDED slot context, rounds and phases, lifecycle, shadow channels, clone, scrubber <---------------+
                  lmk_rec: record FIFO and AXI4 ring writer (dumps, status, measurements, TIC, symbols, search, events, errors)
                  lmk_csr: AXI4-Lite registers, staging, interrupts            lmk_tbase: TIC, PPS, event tags
```

## Features

- Four front ends of 4-bit I/Q at 40 Msps with DC removal, a histogram AGC driving the 6-bit gain word, two mixers and linear-phase decimating filters to 10 Msps (GPS) and 20 Msps (GLONASS band).
- 48 tracking slots on twelve correlator engines, two samples per cycle, in a fixed round of four 64-cycle phases.
- Carrier and code NCOs with 32-bit fractions, an unwrapped code phase, Early, Prompt and Late taps spaced 1/8 to 1 chip, 1 to 20 ms integration with a partial at a programmed epoch, and the GLONASS meander wipe.
- Code windows for GPS PRN 1 to 37 and the GLONASS code from any chip, by constant GF(2) jumps.
- Two shadow channels per slot (rate and mode) applied on the sample of their target epoch, each owned by the host or by hardware.
- Hardware loops: split-bit discriminators on one shared CORDIC and one multiplier, a second-order FLL assisting a third-order PLL designed in the discrete domain, a carrier-aided DLL, eight profiles, lock detectors and a C/N0 estimator, 73 cycles per dump.
- Bit synchronization: GPS bit-edge histogram, GLONASS meander and bit edge, meander removal, the 30-bit time mark and symbol records, with the switch to a bit-aligned tracking length.
- Snapshot of up to 65,536 samples at two samples per chip into two SRAM macros, and a 128-lag search with Doppler bins, coherent and noncoherent sums and a sorted top four with a noise floor.
- Clone of a slot onto another antenna at a common code epoch with software-given offsets, and the loop state copied.
- SECDED-protected slot context with initialization after reset and a scrubber.
- Sample-exact TIC latching of every slot on one input sample, PPS output and two time-tagged event inputs.
- 64-byte records through a record FIFO into a host ring over AXI4 bursts, with drop counting and interrupt coalescing.

## Build and test

The test command, as run by continuous integration:

```
bash .ci/run
```

It installs the Python packages, then runs `make lint`, `make test`, `make elab`, `make formal` and `make mutants` for the units listed in `dv/mutants/ci_units.txt`.
Single tests run with `make test-one TEST=<name>` (add `IN_SIMULATOR=1` to run a top-level test in the simulator), and the list is `dv/tests/tests.txt`.
Tests that fail and stay in the list are in `dv/tests/known_issues.txt`, with their reasons.
`make coverage` measures coverage, `make synth` synthesizes each unit and the whole design, and three targets repeat the full-length runs outside CI: `make test-full` (long loop and bit synchronization tests at the top level), `make loop-targets` (the closed-loop campaigns and the transmission-time runs) and `make acq-targets` (the search budget, the clone during roll and the handover).

## Measured results

Figures are those of the last run of each target.

| Result | Figure | Requirement | Target |
| --- | --- | --- | --- |
| Transmission time rebuilt from latches, noiseless steady state | GPS 0.27 ns, GLONASS 0.98 ns peak (4 runs per system, last 200 ms); at the top level GPS 0.03 ns, GLONASS 0.09 ns over 23 TICs | 2 ns | `make loop-targets` |
| Transmission time at 45 dB-Hz over 200 ms | standard deviation GPS 1.58 ns, GLONASS 3.85 ns (worst 200 ms window of 10 runs of 500 ms); at the top level 2.24 ns and 3.29 ns over 302 ms | 10 ns | `make loop-targets` |
| 10 g acceleration step at 35 dB-Hz, dynamic profile | no cycle slip and no loss of lock in 25 seeds per system (2 s runs, step at 0.8 s), peak phase excursion 0.385 cycle, longest stretch without phase lock 335 ms against the 500 ms loss time | no slip, no loss of lock | `make loop-targets` |
| Noise-only slips at 35 dB-Hz | dynamic profile none in 17.9 s per system; the 1 ms pull-in profile 95 (GPS) and 113 (GLONASS) half-cycle slips in 17.9 s | none stated for pull-in | `make loop-targets` |
| Loop cycles per dump and queue depth, 48 slots at 1 ms | 74 cycles from transfer to commit, queue peak 46 of 256 | 400 cycles, 48 entries | `make loop-targets` |
| Search of 2,046 hypotheses by 41 bins over 4 ms | 5,368,868 cycles from the start write to the search interrupt, true cell found | 5.5 M cycles | `make acq-targets` |
| Clone onto the neighboring antenna during 4 rpm roll | phase lock 2.20 ms after the target starts, no jump in the epoch count | 20 ms | `make acq-targets` |
| Acquisition to tracking handover | found in a full-window search, armed from the result, phase lock 3.48 ms after the start block | locks | `make acq-targets` |
| Loops closed by the host model | software-loop slots hold lock over the last 50 ms of a 60 ms run, records bit-exact (the 20 ms version is in the test list) | lock over 50 ms | `make test-full` |
| Bit-exact dumps, partials and TIC latches, 48 slots of GPS and GLONASS on four antennas, against the reference model | 194 records over 4.35 ms, no mismatch, every measurement record of a TIC on the same sample | bit-exact, zero skew | `make test-one TEST=track_all48` |
| Fixed-point loss of the front end against floating point at 45 dB-Hz | 0.08 to 0.12 dB | 1.5 dB | `make test-one TEST=py_bounds` |
| Fixed-point error of the loop arithmetic against floating point | within a tenth of each target (13 checks) | | `make test-one TEST=py_loop_bounds` |
| Code chips of GPS PRN 1 to 37 and the GLONASS code | every chip checked, 38 of 38 codes | | `make test-one TEST=py_codes` |

The loop targets were measured on the closed-loop bench, which drives the loop RTL from a per-sample engine model fed by band samples generated from truth.
Those full-length campaigns, the 60 ms host-loop run and the search, clone and handover targets were run before the loop's last change (C/N0 from the prompt magnitude, and the lock detector's adders split over two cycles), which alters the C/N0 and power-lock readings but no NCO update.
Their short versions (unit_loop_closed, sim_target_ttime_short, sim_loop_host_closed_short, acq_search_short, acq_clone_lock_short and acq_handover_short) pass on the final design in `make test`.
The search and clone targets were run in the simulator.

| Check | Figure | Target |
| --- | --- | --- |
| Test list | 82 of 82 entries pass (unit benches, top-level tests in Verilator and the simulator, Python checks) | `make test` |
| Formal proofs | 7 of 7 pass: ring replay of both bands, round timing and overruns, slot loads and hardware commits by induction, record order and source waits bounded at depth 24, and the two reset-value mutants of the search feed by induction | `make formal` |
| Mutants | 44 rows drawn across all eleven units: 40 killed, 2 waived with reasons in `dv/mutants/waivers.csv`, 2 proved equivalent by the proofs named in `dv/mutants/equivalent.csv` | `make mutants` |
| Line and branch coverage of the RTL | 97.0 % of lines, 96.7 % of branches, 43 of 46 cover points hit (requirement 90 % each and every point) | `make coverage` |
| Elaboration with the chip rules | no latch, loop, undriven or multiply driven net | `make elab` |

The full-length lists hold two known failures (see below), and `make test-full` was last run on parts only.

Synthesis at the slow corner (1.08 V, 125 C) against a 12.5 ns clock, by the synthesis tool's layout estimate:

| Unit | Cells | Slack | Target |
| --- | --- | --- | --- |
| lmk_dfe | 32,117 | +0.09 ns | `make synth-dfe` |
| lmk_cgen | 1,881 | +0.19 ns | `make synth-cgen` |
| lmk_sched | 201,073 | +0.26 ns | `make synth-sched` |
| lmk_corr | 37,216 | +0.03 ns | `make synth-corr` |
| lmk_tbase | 7,381 | +0.11 ns | `make synth-tbase` |
| lmk_rec | 8,048 | +0.004 ns | `make synth-rec` |
| lmk_csr | 18,459 | +0.26 ns | `make synth-csr` |
| lmk_loop | 45,265 | +0.32 ns | `make synth-loop` |
| lmk_bsync | 72,477 | +0.34 ns | `make synth-bsync` |
| lmk_snap | 6,996 | -0.27 ns | `make synth-snap` |
| lmk_acq | 86,828 | +2.51 ns | `make synth-acq` |
| lmk_top | 1,054,962 | -1.54 ns | `make synth-top` |

The whole design misses the clock.
The engine's lane-1 latch path that missed by 1.70 ns in the last landing is pipelined, and the loop's wide lock-detector adders are split, after which the latest path is the master strobe from `fe_valid_i` to the timebase's sample counter, a net that reaches every front-end pipeline.
Earlier runs of this landing gave -1.67, -1.58, -1.35 and -1.26 ns, the last on the engine alone.
The snapshot's miss is on its read-data output against the port budget of the constraints; in the whole design that output ends in a register of the search.
Place and route has not been run, and the project has no layout target yet.

## Known issues

Tests that fail and stay in the list are also named in `dv/tests/known_issues.txt`, which CI reads.

| Item | Reason |
| --- | --- |
| Whole-design synthesis | misses the 12.5 ns clock by 1.54 ns (best run of this landing -1.26 ns with only the engine changed). The engine's latch and NCO paths and the loop's lock adders were pipelined; the latest path is now the master strobe from `fe_valid_i` to the timebase's sample counter, whose fanout reaches every front-end pipeline. Registering the strobe and samples at the ports would move every port timing of the specification by one cycle and was not attempted |
| Snapshot synthesis on its own | -0.27 ns on the read-data output against the port budget of the constraints; in the whole design the output ends in a register of the search |
| Place and route, equivalence of routed netlists, gate-level run from X | not run, and the project has no layout target yet |
| Coverage | measured by hand with `make coverage`, not part of CI because it repeats the whole test list with coverage builds |
| sim_loop_gps_bitsync_short | the first 20 ms dump after the switch gives no symbol where the Symbols rules of the bit synchronization section give one, so the first symbol record starts one symbol late; listed in the known-issues file and run by `make test-full` |
| sim_loop_pull_in (300 ms) | design and model agree on every record, but the 1 ms pull-in profile of the loop section ends 4 to 6 Hz off and without phase lock, so the profile values miss the run's own pull-in goal; listed in the known-issues file |
| Pull-in profile at 35 dB-Hz | slips about 5 half cycles a second in noise-only runs, as the design review expects of 1 ms integrations; the dynamic profile does not slip |
| Code loop settling | the slow DLL integrator that removes the rounding bias settles with a time constant of about 4.5 s, so the GLONASS code error can wander by up to 22 ns at 45 dB-Hz while its 200 ms standard deviation stays within the target |
| C/N0 at 1 ms | noise alone reads about 31 dB-Hz, above the worked power-lock threshold, so at 1 ms only the phase-lock detector can report a loss |
| A refused loop commit for a slot disabled with its dump still queued | raises an error record and the refused flag, as the connections section states (design review R4-10) |
| Clone model at the top level | the clone tests compare the target's words, epoch count, lock and prompt power, but the loop model is not yet given the clone's integrator copy, so clones of hardware-loop slots are not compared record by record |
| Bit synchronization corners | a mode commit whose target crosses the epoch wrap and a re-arm with a commit in flight are not reached by any test; a full symbol record queue is covered only by an assertion |
| Search internals | the search array never waiting for a code window rests on the code generator's arbitration bound, checked by assertions in simulation and not proved |
| Mutant 55 of bit synchronization | killed by a probe of the batch RAM's write port during the clear; the stray write cannot be seen at the unit's ports |
| Error code 7 | a dump dropped by a full loop queue reaches the record unit only in the record proof and the loop's unit testbench, because the budget keeps the queue from filling at the top level |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | packages, wrappers, units and the top level, with the file list `rtl/lmk_top.f` |
| `dv/` | class-based testbench, reference model, unit testbenches, Python checks, mutant table |
| `doc/` | interface specification and design review |
| `formal/` | formal proof harnesses |
| `syn/` | timing constraints |
| `sw/include/` | register header for software |
| `scripts/` | test runner, mutant, coverage and formal scripts, code table generator |
| `tools/` | tool commands and versions |
