# Limerick-GNSS baseband

Limerick-GNSS is the digital core of a four-antenna GPS C/A and GLONASS L1OF receiver for launch-vehicle avionics.
It is written in SystemVerilog for IHP SG13G2 at one 80 MHz clock.
The interface specification is `doc/interface.rst`, and the tools behind each step are listed in `tools/README.rst`.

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

MEASURED RESULTS PLACEHOLDER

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
