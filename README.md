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
- Hardware loops: split-bit discriminators on one shared CORDIC and one multiplier, an FLL one order below a PLL of up to third order designed in the discrete domain, a pull-in profile with a wide 1 ms frequency range, a carrier-aided DLL, eight profiles, lock detectors and a lag-one C/N0 estimator, 74 cycles per dump.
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

It installs the Python packages, then runs `make lint`, the test list once on coverage builds with the coverage checks after it (`scripts/coverage.py`, the same run as `make coverage`), `make elab`, `make formal` and `make mutants` for the units listed in `dv/mutants/ci_units.txt`.
The coverage run fails on any test that fails and is not listed as known, on a unit under 90 % of its lines or branches, and on a cover point that no test hits and that `dv/coverage/cover_points.txt` does not list with its reason.
Single tests run with `make test-one TEST=<name>` (add `IN_SIMULATOR=1` to run a top-level test in the simulator), `make test` runs the list without coverage, and the list is `dv/tests/tests.txt`.
Tests named `sim_*` run in the simulator and all others in Verilator, which also measures the coverage.
Tests that fail and stay in the list are in `dv/tests/known_issues.txt`, with their reasons.

Outside CI:

| Target | What it runs |
| --- | --- |
| `make synth`, `make synth-<unit>`, `make synth-top` | synthesis of each unit against the unit constraints, and of the whole design |
| `make eqcheck` | equivalence of each unit's synthesized netlist with its RTL |
| `make pnr-unit UNIT=<unit>`, `make pnr-units`, `make pnr-unit-report` | the release layout on IHP SG13G2, unit by unit from one config and one SDC, with the proof of each routed netlist against its RTL (see `syn/pnr/README.rst`) |
| `make pnr`, `make pnr-report`, `make gatelevel`, `make gatelevel-synth`, `make drc` | the hardened and flat layouts of the whole top, their figures, gate-level runs of routed netlists and of the synthesized top, and the PDK's DRC |
| `make test-full` | long loop and bit synchronization tests at the top level |
| `make loop-targets` | the closed-loop campaigns and the transmission-time runs |
| `make acq-targets` | the search budget, the clone during roll and the handover at full length |

## Measured results

Figures are those of the last run of each target on the final design unless a row says otherwise.

| Result | Figure | Requirement | Target |
| --- | --- | --- | --- |
| Transmission time rebuilt from latches, noiseless steady state | GPS 0.223 ns, GLONASS 1.002 ns peak (4 runs per system, each over its last 200 ms, two of them 30 s from 0.05 chip off) | 2 ns | `make loop-targets` |
| Transmission time at 45 dB-Hz over 200 ms | standard deviation GPS 1.28 ns, GLONASS 2.66 ns (worst 200 ms window of 10 runs of 500 ms) | 10 ns | `make loop-targets` |
| 10 g acceleration step at 35 dB-Hz, dynamic profile | no cycle slip and no loss of lock in 25 seeds per system (2 s runs, step at 0.8 s), peak phase excursion 0.380 cycle (GPS) and 0.410 cycle (GLONASS), longest stretch without phase lock 305 ms against the 500 ms loss time | no slip, no loss of lock | `make loop-targets` |
| Pull-in, 1 ms profile at 35 dB-Hz | 8 of 8 runs per case from 250 or 300 Hz and half a chip off, either sign, locked within 480 ms (GPS), 542 ms (GLONASS) and 567 ms (GLONASS channel -7), then no slip and no loss of lock to 1.6 s | 800 ms, as the loop section states | `make loop-targets` |
| Noise-only slips at 35 dB-Hz | none in 17.9 s per system for the pull-in and the dynamic profile | none stated for pull-in | `make loop-targets` |
| Loop cycles per dump and queue depth, 48 slots at 1 ms | 74 cycles from transfer to commit, queue peak 46 of 96 | 400 cycles, 48 entries | `make loop-targets` |
| C/N0 estimate against truth | see the table below | within 2 dB, as the loop section states | `make loop-targets` |
| Search of 2,046 hypotheses by 41 bins over 4 ms | 5,368,874 cycles from the start write to the search interrupt at the top level (5,368,895 in the unit testbench), true cell found | 5.5 M cycles | `make acq-targets` |
| Clone onto the neighboring antenna during 4 rpm roll | phase lock 5.20 ms after the target starts, every record equal to the clone model's, no jump in the epoch count | 20 ms | `make acq-targets` |
| Acquisition to tracking handover | found in a full-window search, armed from the result, phase lock 3.48 ms after the start block | locks | `make acq-targets` |
| Loops closed by the host model | software-loop slots hold lock over the last 50 ms of a 60 ms run, records bit-exact (run before the registered unit boundaries; the 20 ms version is in the test list) | lock over 50 ms | `make test-full` |
| Bit-exact dumps, partials and TIC latches, 48 slots of GPS and GLONASS on four antennas, against the reference model | no mismatch over 4.35 ms, every measurement record of a TIC on the same sample | bit-exact, zero skew | `make test-one TEST=track_all48` |
| Fixed-point loss of the front end against floating point at 45 dB-Hz | 0.08 to 0.12 dB | 1.5 dB | `make test-one TEST=py_bounds` |
| Fixed-point error of the loop arithmetic against floating point | within a tenth of each target (15 checks) | | `make test-one TEST=py_loop_bounds` |
| Code chips of GPS PRN 1 to 37 and the GLONASS code | every chip checked, 38 of 38 codes | | `make test-one TEST=py_codes` |

The loop campaigns were measured on the closed-loop bench, which drives the loop RTL from an engine fed by band samples generated from truth.
The bench now takes that engine from the shared reference model; the figures above come from its earlier engine of its own, which agreed with the shared model on every dump and latch compared (the 45 dB-Hz, pull-in and C/N0 runs, at 1, 5 and 20 ms), and `make loop-targets` has not been rerun on the shared model.
The top-level transmission-time runs of `make loop-targets` pass on the final design in the simulator: `sim_target_ttime` reads GPS 0.268 ns and GLONASS 0.825 ns peak in the noiseless steady state, and `sim_target_ttime_sigma` a standard deviation of 2.503 ns (GPS) and 4.558 ns (GLONASS) at 45 dB-Hz.

C/N0 estimate (mean reading in dB-Hz) against the truth, closed loop, by integration length:

| Truth | GPS 1 / 5 / 10 / 20 ms | GLONASS 1 / 5 / 10 / 20 ms |
| --- | --- | --- |
| 25 | 21.6 / 23.3 / 21.3 / 16.8 | 17.2 / 22.9 / 25.2 / 24.6 |
| 30 | 29.3 / 29.1 / 30.3 / 24.9 | 28.9 / 29.6 / 29.3 / 23.6 |
| 35 | 34.8 / 34.3 / 34.0 / 35.7 | 35.0 / 33.7 / 33.8 / 34.4 |
| 40 | 40.1 / 38.9 / 39.4 / 39.0 | 39.7 / 40.2 / 40.9 / 38.5 |
| 45 | 44.8 / 44.3 / 45.7 / 44.7 | 44.8 / 44.8 / 45.3 / 44.0 |
| 50 | 49.4 / 49.7 / 49.2 / 49.2 | 49.8 / 49.8 / 50.3 / 49.1 |

Noise alone reads 8.6 dB-Hz on average at 1 ms and 23.3 dB-Hz at 5 ms, under the power-lock threshold, though single 1 ms readings reach 26 dB-Hz in about 6 % of dumps.

| Check | Figure | Target |
| --- | --- | --- |
| Test list | 103 of 103 entries pass on coverage builds, with no known issue left in the list; the whole CI run took 56 minutes on eight cores with up to eight tests at once beside the builds, on a machine loaded by layout runs | `bash .ci/run` (coverage run) |
| Line and branch coverage of the RTL | 98.9 % of lines and 96.9 % of branches, every unit at 90 % or more of both; 48 of 51 cover points hit and the other three listed with their reasons in `dv/coverage/cover_points.txt` | `bash .ci/run` (the same checks as `make coverage`) |
| Formal proofs | 16 of 16 pass, all full proofs by k-induction or PDR: ring replay of both bands, round timing and overruns, slot loads, the request sequencer's commit bound (200 cycles), the bank's shared-access bound (48 cycles), record order and no duplication with the source grant bounds (5 and 13 cycles), the code generator's grant bound (13 cycles) and response latency, and eight two-copy equivalence proofs of mutants | `make formal` |
| Mutants | 90 rows drawn across all eleven units (at least ten in the scheduler, engine, loop, bit synchronization, record unit and search, six in the others, 69 in control logic): 81 killed, 8 proved equivalent, 1 waived with its reason, none surviving | `make mutants` |
| Equivalence of each unit's synthesized netlist with its RTL | 11 of 11 proved, the SRAM macros compared at their pins | `make eqcheck` |
| Elaboration with the chip rules | no latch, loop, undriven or multiply driven net | `make elab` |

Equivalence check of the final design (one run of every unit, four threads, on a machine loaded by other runs):

| Unit | Cells | Result | Seconds |
| --- | --- | --- | --- |
| lmk_dfe | 31,260 | proved | 36 |
| lmk_cgen | 2,137 | proved | 4 |
| lmk_tbase | 7,590 | proved | 9 |
| lmk_rec | 8,208 | proved | 10 |
| lmk_sched | 201,461 | proved | 114 |
| lmk_corr | 36,040 | proved | 30 |
| lmk_csr | 18,500 | proved | 16 |
| lmk_loop | 49,355 | proved | 40 |
| lmk_bsync | 71,565 | proved | 37 |
| lmk_snap | 7,058 | proved | 10 |
| lmk_acq | 86,591 | proved | 36 |

Synthesis at the slow corner (1.08 V, 125 C) against a 12.5 ns clock.
The slack is given twice: by the synthesis tool's layout estimate, which is its own verdict on the clock, and by its timing of the mapped netlist before placement.
Each unit is synthesized alone against the unit constraints (`syn/lmk_unit.sdc`), which leave an output 1.75 ns and give an input what a registered neighbor leaves, so a unit that meets alone keeps its boundary inside the whole design.

| Unit | Cells | Slack by the estimate | Netlist WNS / TNS | Target |
| --- | --- | --- | --- | --- |
| lmk_dfe | 31,260 | +0.27 ns | -2.17 / -8.3 ns | `make synth-dfe` |
| lmk_cgen | 2,137 | +0.85 ns | +1.40 ns | `make synth-cgen` |
| lmk_sched | 201,461 | +0.007 ns | +0.84 ns | `make synth-sched` |
| lmk_corr | 36,040 | +0.14 ns | -1.06 / -60 ns | `make synth-corr` |
| lmk_tbase | 7,590 | +0.02 ns | -1.86 / -57 ns | `make synth-tbase` |
| lmk_rec | 8,208 | +0.36 ns | -0.92 / -4.9 ns | `make synth-rec` |
| lmk_csr | 18,500 | +0.08 ns | +1.11 ns | `make synth-csr` |
| lmk_loop | 49,355 | +0.13 ns | -2.35 / -234 ns | `make synth-loop` |
| lmk_bsync | 71,565 | +0.01 ns | +0.18 ns | `make synth-bsync` |
| lmk_snap | 7,058 | +0.37 ns | +0.33 ns | `make synth-snap` |
| lmk_acq | 86,591 | +0.19 ns | +0.64 ns | `make synth-acq` |
| lmk_top | 1,039,754 | -0.78 ns | -2.81 / -2,687 ns | `make synth-top` |

Every unit drives its outputs from flops, and the front-end pins pass one register at the top.
Every unit meets the clock alone by the estimate, and the whole design misses it by 0.78 ns.
The latest path of the whole is the loop's lock detector sum (`u_loop.u_core.u_lock.change_part_q` to `diff_new_q`).
The netlist timing of the whole is 2.81 ns short, on the engines' NCO recurrence (`u_corr.u_nco`), the lock detector sum, the GLONASS mixer's phase, the scheduler's round count into the NCO rate, and the register file's PPS period into the time base.
Its best run, on an earlier design, met by +0.01 ns by the estimate, and small RTL changes move the estimate of the whole between -0.78 and -2.44 ns.

The layout and its figures are in `syn/pnr/README.rst`.
The block is far past 40,000 cells, so the release layout takes each of the eleven units whole, from one config and one SDC (`make pnr-units`, figures by `make pnr-unit-report`).
Every unit is routed with no unrouted net, no DRC fault from the router and no antenna fault, and the routed netlist of every unit is proved equal to its RTL.
Every unit closes setup and hold at the slow and fast corners; the loop and bit synchronization do so with settings of their own in the unit config (a higher utilization and TopMetal1 for routing, so that their clock trees cross the SRAM macros, and a hold margin of 0.35 ns for the bit synchronization), and their closest margins are small (loop setup +0.078 ns, bit synchronization hold +0.045 ns at the fast corner).
The whole top has not been laid out, so the routes between units and the clock tree across the block are not measured.
The synthesized netlist of the whole design passes `sys_reg_reset` from unknown values in the simulator, with every control output known on all 16,286 cycles after reset (`make gatelevel-synth`).

## Known issues

Tests that fail and stay in the list are also named in `dv/tests/known_issues.txt`, which CI reads.

| Item | Reason |
| --- | --- |
| Whole-design synthesis | misses the 12.5 ns clock by 0.78 ns by the estimate and by 2.81 ns by the netlist timing (`make synth-top`), on the loop's lock detector sum, the engines' NCO recurrence, the GLONASS mixer's phase and two paths between units; every unit meets alone by the estimate, and five units (front end, engine, time base, record unit, loop) are short by the netlist timing alone; two attempts were made |
| Layout | every unit is laid out whole and closes at both corners (`make pnr-units`), but the whole top is not laid out (the flat and hardened runs stopped in global placement within the hour), so the routes between units, the clock tree across the block and whether the top leaves TopMetal1 free over the loop and bit synchronization are not measured; the PDK's DRC was not run on the unit layouts; the bit synchronization keeps only +0.045 ns of hold at the fast corner, because paths into its macros lose 0.21 to 0.31 ns of hold after the detailed route, which no repair step follows |
| Scheduler context in flops | the twelve context banks (27,648 bits) are held in flops, about 16 % of the cells outside the engines; two 64 x 64 macros a bank would hold them |
| C/N0 below 35 dB-Hz | in the closed loop the estimate reads up to 8.2 dB low (GPS at 20 ms and 25 dB-Hz) because the loop's own phase noise lowers the lag-one correlation, so the 2 dB of the loop section is met from 35 dB-Hz up only, and the C/N0 campaign of `make loop-targets` fails |
| Loss of the signal at 20 ms integration | at 45 dB-Hz phase lock takes about 90 dumps (1.8 s) to clear after the signal goes, and power lock from a settled reading at the worked 26 dB-Hz threshold an estimated 160 dumps, so a loss is reported long after the half second of LOSS_TIME; the short test-list run (sim_loop_signal_loss_20ms) checks the loss rules through power lock alone, and only `make test-full` (sim_loop_signal_loss_20ms_full) waits for phase lock to clear |
| C/N0 after lock at 20 ms | the first tracking dump takes its power difference against the dump before the first carrier step, so the reading at lock is about 10 dB low (34.4 against 45 dB-Hz) and comes within 2 dB only after an estimated 70 dumps |
| `make test-full` | not run in full on the final design (its GLONASS time-mark run alone takes hours); the GPS bit-sync and pull-in runs pass, and the GLONASS time mark is reached only there |
| Loop-target figures | measured with the closed-loop bench's earlier engine of its own, which agreed with the shared model on every dump and latch compared; `make loop-targets` has not been rerun since the bench moved to the shared model |
| Mutants that no test can kill | row 3 is waived with its reason in `dv/mutants/waivers.csv`, and rows 47, 49, 72, 73, 94, 96, 102 and 106 are proved equivalent by the proofs named in `dv/mutants/equivalent.csv` |
| Code loop settling | the slow DLL integrator that removes the rounding bias settles with a time constant of about 4.5 s, so the mean code error at 45 dB-Hz reaches 18 ns (GPS) and 34 ns (GLONASS) over 500 ms while the standard deviation stays within the target |
| A refused loop commit for a slot disabled with its dump still queued | raises an error record and the refused flag, as the connections section states (design review R4-10) |
| Bit synchronization corners | the three corners (a mode commit across the epoch wrap, a re-arm with a commit in flight, a full symbol record queue) are checked in the unit testbench; only the first is reached at the top level |
| CI time on a machine of two cores | estimated at about 92 minutes from per-step CPU times (the list takes about 80 minutes with two tests at once beside the builds, led by the Verilator runs of the top-level loop tests at 8 to 16 minutes each), under the 120-minute limit but not measured as a whole run on two cores |
| Record sequence wrap | after 2^32 dropped records the host sees a repeated sequence number, the 32-bit limit of the records section |
| Error code 7 | a dump dropped by a full loop queue reaches the record unit only in the record proof and the loop's unit testbench, because the budget keeps the queue from filling at the top level |
| Sticky flags not reached at the top level | FAULT needs a double-bit error in the slot context, which no pin can plant, and RESYNC_LOST cannot arise from the pins because every round replays the newest block; both are checked in the scheduler's unit testbench only |
| Scheduler unit testbench start state | the scheduler's unit testbench starts from zeroed state; the random start state is checked at the top level in the simulator only (sim_sys_random_start) |


## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | packages, wrappers, units and the top level, with the file list `rtl/lmk_top.f` |
| `dv/` | class-based testbench, reference model, unit testbenches, Python checks, mutant table |
| `doc/` | interface specification and design review |
| `formal/` | formal proof harnesses and checkers, listed in `formal/README.rst` |
| `syn/` | timing constraints of the whole design and of one unit, and the layout settings in `syn/pnr/` |
| `sw/include/` | register header for software |
| `scripts/` | test runner, mutant, coverage and formal scripts, code table generator |
| `tools/` | tool commands and versions |
