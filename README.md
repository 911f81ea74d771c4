# Limerick-GNSS baseband

Limerick-GNSS is the digital core of a four-antenna GPS C/A and GLONASS L1OF receiver for launch-vehicle avionics.
It is written in SystemVerilog for IHP SG13G2 at one 80 MHz clock.
The specification is the Limerick-GNSS interface specification in `doc/`, and the tools behind each step are listed in `tools/`.

```
 fe[0..3] --> lmk_dfe x4 --> GPS ring, GLONASS ring (x4) ==8 ring buses==> lmk_corr x12 --dumps--> lmk_rec --> AXI4 master
   ^  gain                                                  ^    |   ^                                ^
   +------------------------------------------------------  |    |   +-- code windows -- lmk_cgen      |
                                                            |    +--latches--> lmk_tbase --records----+
                  lmk_sched: SECDED slot context, rounds and phases, lifecycle, shadow requests, scrubber
                  lmk_csr: AXI4-Lite registers, staging, interrupts            lmk_tbase: TIC, PPS, event tags
```

## Features

- Four front ends of 4-bit I/Q at 40 Msps with DC removal, a histogram AGC driving the 6-bit gain word, two mixers and linear-phase decimating filters to 10 Msps (GPS) and 20 Msps (GLONASS band).
- 48 tracking slots on twelve correlator engines, two samples per cycle, in a fixed round of four 64-cycle phases.
- Carrier and code NCOs with 32-bit fractions, an unwrapped code phase, Early, Prompt and Late taps spaced 1/8 to 1 chip, 1 to 20 ms integration with a partial at a programmed epoch, and the GLONASS meander wipe.
- Code windows for GPS PRN 1 to 37 and the GLONASS code from any chip, by constant GF(2) jumps.
- Two shadow channels per slot (rate and mode) applied on the sample of their target epoch, with a per-round copy that decides exactly which updates are late.
- SECDED-protected slot context with initialization after reset and a scrubber.
- Sample-exact TIC latching of every slot on one input sample, PPS output and two time-tagged event inputs.
- 64-byte records (dump, status, measurement, TIC, event, error) through a record FIFO into a host ring over AXI4 bursts, with drop counting and interrupt coalescing.

Loops, bit synchronization, snapshot, acquisition and cloning are later releases. Their registers and record formats are already in the specification.

## Build and test

The test command, as run by continuous integration:

```
bash .ci/run
```

It installs the Python packages, then runs `make lint`, `make test`, `make elab` and `make mutants` for the units whose tests pass.
Single tests run with `make test-one TEST=<name>`, and the list is `dv/tests/tests.txt`.
Tests that fail and stay in the list are in `dv/tests/known_issues.txt`, with their reasons.
`make formal` runs the formal proofs, `make coverage` the coverage measurement and `make synth` the synthesis of each unit.

## Measured results

Figures are those of the last run of each target. Targets of the requirements that depend on units not built yet (transmission time, the 10 g step, the clone handover and the search budget) were not measured.

| Result | Figure | Target |
| --- | --- | --- |
| Bit-exact dumps, partials and TIC latches, 48 slots of GPS and GLONASS on four antennas, against the reference model | 194 records over 4.35 ms, no mismatch, every measurement record of a TIC on the same sample | `make test-one TEST=track_all48` |
| Test list | 46 of 48 entries pass, and the 2 that fail are listed as known issues | `make test` |
| Line and branch coverage of the RTL, before the last five system tests were added | 99.0 % of lines, 96.4 % of branches, 30 of 37 cover points hit | `make coverage` |
| Formal proofs (ring replay of both bands, round timing, slot loads, record order) | 5 of 5 pass, four by induction and the record proof bounded at depth 24 | `make formal` |
| Mutants | 28 of 30 killed, 2 waived with reasons in `dv/mutants/waivers.csv` | `make mutants` |
| Fixed-point loss against a floating-point chain at 45 dB-Hz | 0.08 to 0.12 dB (bound 1.5 dB) | `make test-one TEST=py_bounds` |
| Code chips of GPS PRN 1 to 37 and the GLONASS code | every chip checked, 38 of 38 codes | `make test-one TEST=py_codes` |

Synthesis at the slow corner (1.08 V, 125 C) against a 12.5 ns clock, by the synthesis tool's layout estimate:

| Unit | Cells | Slack | Target |
| --- | --- | --- | --- |
| lmk_dfe | 32,117 | +0.09 ns | `make synth-dfe` |
| lmk_cgen | 1,881 | +0.19 ns | `make synth-cgen` |
| lmk_sched | 193,096 | +1.01 ns | `make synth-sched` |
| lmk_corr | 28,622 | +0.28 ns | `make synth-corr` |
| lmk_tbase | 7,242 | +0.08 ns | `make synth-tbase` |
| lmk_rec | 7,205 | +0.29 ns | `make synth-rec` |
| lmk_csr | 8,052 | +0.84 ns | `make synth-csr` |
| lmk_top | 715,139 | -1.70 ns | `make synth-top` |

The whole design misses the clock. The first run missed by 1.51 ns (695,217 cells), and the run after the engine, scheduler and timebase paths were shortened missed by 1.70 ns on the engine's path from the active context to the TIC latch of lane 1, which is not yet pipelined. Place and route has not been run, and the project has no layout target yet.

## Known issues

Tests that fail and stay in the list are also named in `dv/tests/known_issues.txt`, which CI reads.

| Item | Reason |
| --- | --- |
| Loops, bit synchronization, snapshot, search and clone | not built yet, so their register regions answer SLVERR and the targets that need them are not measured |
| Whole-design synthesis | misses the 12.5 ns clock by 1.70 ns (best of two attempts 1.51 ns) on the engine's lane-1 TIC latch path |
| Place and route, equivalence of routed netlists, gate-level run from X | not run |
| Coverage and formal targets | run by hand, not yet part of CI |
| Cover points of the record and timebase units (late latch, missing slot at a TIC close, restart with bursts outstanding, two drops in one cycle, all sources at once, a set against a W1C clear, a slot response with ready) | seven were not reached by the coverage run; tests aimed at six of them were added afterwards and the coverage was not measured again, and no port stimulus for the late latch is known |
| Records of bursts in flight at a ring restart | sys_rec_restart_drop reads some of them back after the restart, against the Restart rule of the records section, and the cause (record writer or the test's host model) is not yet traced |
| sys_rec_all_sources | fails because its own slots never start, and is listed in the known-issues file |
| A GLONASS block completing on the first cycle of a round that started for a waiting block | the reference model counts an overrun there and the scheduler does not, and no test reaches the case |
| A code epoch pending across a block boundary | kept in a bit inside the engine, so a host read of the slot words between the two blocks does not show it |
| Event misses on both inputs in one cycle | counted in one error record, as the error unit takes one pulse per code and cycle |
| AGC decision at exactly target plus dead band, and outputs with an antenna disabled | not reached by the front-end testbench |
| lmk_corr.sv | about 770 lines, past the split guideline of 600 lines of logic |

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
