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
                  lmk_aid: AXI4-Stream aiding intake, 64-message FIFO, slot checks, aiding generations --drain--> lmk_loop
                  lmk_csr: AXI4-Lite registers, staging, interrupts            lmk_tbase: TIC, PPS, event tags
```

## Features

- Four front ends of 4-bit I/Q at 40 Msps with DC removal, a histogram AGC driving the 6-bit gain word, two mixers and linear-phase decimating filters to 10 Msps (GPS) and 20 Msps (GLONASS band).
- Interference mitigation in each front end: a pulse blanker with an 8-sample look-ahead and a programmable extension, and two cascaded adaptive notch sections with off, manual and automatic modes, at one fixed latency whether they are on or off.
- 48 tracking slots on twelve correlator engines, two samples per cycle, in a fixed round of four 64-cycle phases.
- Carrier and code NCOs with 32-bit fractions, an unwrapped code phase, Early, Prompt and Late taps spaced 1/8 to 1 chip, 1 to 20 ms integration with a partial at a programmed epoch, and the GLONASS meander wipe.
- Code windows for GPS PRN 1 to 37 and the GLONASS code from any chip, by constant GF(2) jumps.
- Two shadow channels per slot (rate and mode) applied on the sample of their target epoch, each owned by the host or by hardware.
- Hardware loops: split-bit discriminators on one shared CORDIC and one multiplier, an FLL one order below a PLL of up to third order designed in the discrete domain, a pull-in profile with a wide 1 ms frequency range, a carrier-aided DLL, eight profiles, lock detectors on bounded per-dump averages that clear within 100 ms of a loss at any length, a C/N0 estimator that takes the prompt magnitudes from C/N0 T of 4 and the lag-one correlation below, each slot's phase-lock flag at the top, 74 cycles per dump.
- Bit synchronization: GPS bit-edge histogram, GLONASS meander and bit edge, meander removal, the 30-bit time mark and symbol records, with the switch to a bit-aligned tracking length.
- Snapshot of up to 65,536 samples at two samples per chip into two SRAM macros, and a 128-lag search with Doppler bins, coherent and noncoherent sums and a sorted top four with a noise floor.
- Clone of a slot onto another antenna at a common code epoch with software-given offsets, and the loop state copied.
- SECDED-protected slot context with initialization after reset and a scrubber.
- Sample-exact TIC latching of every slot on one input sample, PPS output and two time-tagged event inputs.
- Carrier-phase single differences between antennas for attitude: a table of 36 slot pairs with calibration offsets, differences in 16.16 cycles at every TIC with saturation, the half-cycle state from the prompt signs of common epochs, and a slip test against the trapezoid of the latched rate differences over the actual TIC spacing, written as DIFF records behind the TIC record.
- Inertial aiding over an AXI4-Stream port: time-tagged frequency and rate messages through a 64-message FIFO into each aided slot's record, extrapolated to the dump's target epoch and added to the committed carrier rate, with generation checks, staleness and bumpless hand-overs.
- 64-byte records through a record FIFO into a host ring over AXI4 bursts, with drop counting and interrupt coalescing.

## Ports

Every port is synchronous to `clk_i` except `rst_ni` and `event_i`, and the interface specification gives each signal's timing.

| Ports | Width | Use |
| --- | --- | --- |
| `clk_i`, `rst_ni` | 1 | 80 MHz clock, asynchronous active-low reset |
| `fe_valid_i`, `fe_i_i`, `fe_q_i` | 4 antennas x (1, 4, 4) | sample enable and two's complement I and Q per antenna, sampled on the master strobe |
| `fe_gain_o` | 4 antennas x 6 | AGC gain word to each RF front end |
| `s_axil_*` | 16-bit address, 32-bit data | AXI4-Lite register slave |
| `m_axi_aw*`, `m_axi_w*`, `m_axi_b*` | 32-bit address, 64-bit data | AXI4 write master into the host's record ring, 8-beat bursts, no read channels |
| `s_axis_aid_*` | 64-bit TDATA, TVALID, TREADY, TLAST | AXI4-Stream slave for inertial aiding, two beats a message |
| `irq_o` | 4 | level interrupts: records, search and time, tracking, errors |
| `pps_o` | 1 | pulse per second |
| `event_i` | 2 | time-tagged event inputs |

## Build and test

The test command, as run by continuous integration:

```
bash .ci/run
```

It installs the Python packages, then runs `make lint`, the test list once on coverage builds with the coverage checks after it (`scripts/coverage.py`, the same run as `make coverage`) and `make elab`.
`make formal` and `make mutants` (for the units listed in `dv/mutants/ci_units.txt`) need no coverage build, so they run beside the test list at the lowest priority on half the cores, and their output follows the test list's. Every check runs to its end, and any failure fails the run.
The coverage run fails on any test that fails and is not listed as known, on a unit under 90 % of its lines or branches, and on a cover point that no test hits and that `dv/coverage/cover_points.txt` does not list with its reason.
Each test leaves its own coverage file (`<test>_<seed>.dat` in the build folder's `coverage/`), and `scripts/coverage.py --compare A.dat B.dat ...` lists the RTL lines, branches and cover points that A reaches and none of the others do, which is how a shortened test is checked against its longer run and the rest of the list.
Single tests run with `make test-one TEST=<name>` (add `IN_SIMULATOR=1` to run a top-level test in the simulator), `make test` runs the list without coverage, and the list is `dv/tests/tests.txt`.
Tests named `sim_*` run in the simulator and all others in Verilator, which also measures the coverage.
Tests that fail and stay in the list are in `dv/tests/known_issues.txt`, with their reasons.

Outside CI:

| Target | What it runs |
| --- | --- |
| `make synth`, `make synth-<unit>`, `make synth-top` | synthesis of each unit against the unit constraints, and of the whole design |
| `make equiv` | equivalence of each unit's synthesized netlist with its RTL |
| `make synth`, then `make pnr` | the release's layout: every unit laid out alone and proved, then the netlist of `make synth` at gate level, failing on any miss (see Layout below) |
| `make pnr-unit UNIT=<unit>`, `make pnr-units`, `make pnr-unit-report` | the layout on IHP SG13G2 of every unit as a block, from one config and one SDC, with the proof of each routed netlist against its RTL (see `syn/pnr/README.rst`) |
| `make pnr-top`, `make pnr-top-eq`, `make pnr-top-report` | the layout of the top from the routed units as blocks, the proof of its routed netlist with the units as black boxes, and its figures |
| `make gatelevel`, `make gatelevel-synth`, `make drc DRC_DESIGN=<unit or top>` | gate-level runs of the routed units and top and of the netlist of `make synth-top`, and the PDK's DRC |
| `make test-full` | long loop and bit synchronization tests at the top level |
| `make loop-targets` | the closed-loop campaigns and the transmission-time runs |
| `make acq-targets` | the search budget, the clone during roll and the handover at full length |

## Measured results

Figures are from the last run of each target, and a row or paragraph names the commit where that run was on an earlier one.

| Result | Figure | Requirement | Target |
| --- | --- | --- | --- |
| Transmission time rebuilt from latches, noiseless steady state | GPS 0.223 ns, GLONASS 0.992 ns peak (4 runs per system, each over its last 200 ms, two of them 30 s from 0.05 chip off) | 2 ns | `make loop-targets` |
| Transmission time at 45 dB-Hz over 200 ms | standard deviation GPS 1.28 ns, GLONASS 2.57 ns (worst 200 ms window of 10 runs of 500 ms) | 10 ns | `make loop-targets` |
| Loss of the signal at 1, 5, 10 and 20 ms | from 25 to 50 dB-Hz, 12 runs per length and system: phase and power lock clear within 35 ms of the loss at the latest and the lost flag is set within 515 ms, against bounds of 102 to 140 ms and 202 to 640 ms, none late | both flags within 100 ms and two dumps, the lost flag within LOSS_TIME and that | `make loop-targets` (loss campaign) |
| Phase lock at 35 dB-Hz | on 98.2 to 100 % of the dumps at 1, 5, 10 and 20 ms, 3 runs per length and system | at least 90 % | `make loop-targets` (share campaign) |
| 10 g acceleration step at 35 dB-Hz, dynamic profile | no cycle slip and no loss of lock in 25 seeds per system (2 s runs, step at 0.8 s), peak phase excursion 0.381 cycle (GPS) and 0.411 cycle (GLONASS), longest stretch without lock 235 ms and 230 ms against the 500 ms loss time | no slip, no loss of lock | `make loop-targets` |
| Aided 10 g step at 30 dB-Hz, aided profile | no cycle slip and no loss of lock in 25 seeds per system (3 s runs, step at 2 s, counted from 1.6 s, 74,750 messages per system, every read of the aid applied), with one message a millisecond from truth carrying 1 Hz rms error and 10 ms latency on the loop's drain port; peak phase excursion 0.291 cycle (GPS) and 0.287 cycle (GLONASS), longest stretch without phase lock 260 ms and 280 ms against the 500 ms loss time; armed from truth and held for its first 20 ms in the pull-in profile with the FLL off | no slip, no loss of lock | `make loop-targets` (aided campaign) |
| Pull-in, 1 ms profile at 35 dB-Hz | 8 of 8 runs per case from 250 or 300 Hz and half a chip off, either sign, locked within 441 ms (GPS), 437 ms (GLONASS) and 498 ms (GLONASS channel -7), then no slip and no loss of lock to 1.6 s | 800 ms, as the loop section states | `make loop-targets` |
| Noise-only slips at 35 dB-Hz | none in 17.9 s per system for the pull-in and the dynamic profile | none stated for pull-in | `make loop-targets` |
| Loop cycles per dump and queue depth, 48 slots at 1 ms | 74 cycles from transfer to commit, queue peak 46 of 96 | 400 cycles, 48 entries | `make loop-targets` |
| C/N0 estimate against truth | see the table below: within 2 dB from 30 to 50 dB-Hz at every length, both systems; at 25 dB-Hz 2.0 to 7.8 dB low at GPS 1 and 10 ms and GLONASS 1, 5 and 20 ms, the five runs in which the loop slipped (2 to 99 half cycles) and held no lock over its last 200 ms | within 2 dB from 25 to 50 dB-Hz, as the loop section states | `make loop-targets` (C/N0 campaign) |
| C/N0 estimator alone, on phase-true prompts with white noise | mean reading from 25 to 50 dB-Hz within 0.8 dB of the truth at every length of both systems, except GLONASS 1 ms, 1.3 dB low at 25 and 30 dB-Hz, because the meander turns the sign of one pair in ten and below 5 ms the correlation keeps each pair's sign; at 25 dB-Hz GPS 24.3 / 25.8 / 25.5 / 25.0 and GLONASS 23.7 / 25.7 / 25.4 / 25.3 dB-Hz at 1 / 5 / 10 / 20 ms | within 2 dB | `make test-one TEST=py_loop_bounds` |
| C/N0 reading 40 pairs after a restart, GPS 5 ms at 45 dB-Hz, phase-true prompts, 1000 runs | mean 45.03 dB-Hz, rms spread 1.25 dB, 11.6 % of single readings outside 2 dB, three readings in a row within 2 dB by pair 40 in 97.1 % of runs; with the earlier weight that halved on every pair 1.49 dB, 18.5 % and 84.5 % | within 2 dB | `make test-one TEST=py_loop_bounds` |
| C/N0 after a length change from 1 ms to 5 ms on the first bit edge 40 ms after the arm, 45 dB-Hz, 20 runs per system | mean reading 44.9 (GPS) and 45.1 dB-Hz (GLONASS) 40 dumps after phase lock, single readings within 2.8 and 2.1 dB, one reading of each system outside 2 dB; three readings in a row within 2 dB by the 40th dump after phase lock in 19 of 20 (GPS) and 20 of 20 runs (GLONASS); with the earlier weight on the same seeds 16 of 20 and 20 of 20 | within 2 dB 40 dumps after phase lock | `make loop-targets` (change campaign) |
| Noise alone | mean reading GPS 8.4 / 22.9 / 20.3 / 17.0 dB-Hz and GLONASS 6.5 / 23.4 / 20.5 / 17.0 dB-Hz at 1 / 5 / 10 / 20 ms; phase and power lock together on at most 0.4 % of dumps | under the 26 dB-Hz lock threshold | `make loop-targets` (noise campaign) |
| C/N0 reading 40 dumps after phase lock | mean of 4 runs against 35 and 45 dB-Hz: GPS 34.6 and 44.2 (1 ms), 35.6 and 44.6 (5 ms), 35.4 and 44.0 (10 ms), 35.1 and 45.2 (20 ms); GLONASS 34.5 and 44.9, 36.0 and 44.7, 35.0 and 44.8, 34.7 and 44.8; single readings within 2.1 dB (2.9 dB with the earlier weight) | within 2 dB | `make loop-targets` (probe campaign) |
| Search of 2,046 hypotheses by 41 bins over 4 ms | 5,368,874 cycles from the start write to the search interrupt at the top level (5,368,895 in the unit testbench), true cell found | 5.5 M cycles | `make acq-targets` |
| Clone onto the neighboring antenna during 4 rpm roll | phase lock 5.20 ms after the target starts, every record equal to the clone model's, no jump in the epoch count | 20 ms | `make acq-targets` |
| Attitude differences during 4 rpm roll, noiseless, 36 pairs | every DIFF record equal to the model's, the 209 results from 15 ms after the clones within 0.0163 cycle of the geometry, half-cycle state decided and right, the planted slip, the disabled slot and its new clone flagged, reset in mid-walk passed (23.5 ms simulated, 367 s of one core on a plain build and 479 s on a coverage build) | 0.02 cycle | `make test-one TEST=track_att_roll` |
| Attitude unit alone, driven from the model's latches and dumps | 50 TICs and 52 walks per seed, 1,811 results and 445 DIFF records equal to the model's, 20 uneven and skipped TICs over 2.7 s of roll with no slip flagged, the slip and half-cycle logic at their limits, 2 seeds | bit-exact | `make test-one TEST=unit_att` |
| C/N0 after a length change at the top level, GPS 45 dB-Hz, 1 ms to 5 ms on a bit edge | the changed slot reads 43.07 to 43.25 dB-Hz from 37 dumps after phase lock, within 2 dB, and every loop word equals the model's; the slot that only takes its first carrier step settles from 6 dumps | within 2 dB 40 dumps after phase lock | `make test-one TEST=sim_loop_cn0_lock_5ms` |
| Acquisition to tracking handover | found in a full-window search, armed from the result, phase lock 3.48 ms after the start block | locks | `make acq-targets` |
| Loops closed by the host model | software-loop slots hold lock over the last 50 ms of a 60 ms run, records bit-exact (run before the registered unit boundaries; the 20 ms version is in the test list) | lock over 50 ms | `make test-full` |
| Bit-exact dumps, partials and TIC latches, 48 slots of GPS and GLONASS on four antennas, against the reference model | no mismatch over 4.35 ms, every measurement record of a TIC on the same sample | bit-exact, zero skew | `make test-one TEST=track_all48` |
| Aiding applied on the target epoch, two GPS slots and a GLONASS slot aided from the truth with 0 to 1 Hz rms error and 0.5 to 7 ms latency, a GPS slot on the same stream with aiding disabled | every record and every commit of the GPS slot equal to the model's, which adds the extrapolated aid on the target epoch; 7 aided commits on each aided slot and none on the other, every slot in phase and power lock at the end of the 8 ms run | bit-exact | `make test-one TEST=aid_applied` |
| Aiding at full rate, 48 slots at 1 ms, one message per slot per millisecond | 152 messages sent by the 48 streams of a 3 ms run (at least 144 required) and all 152 taken, TREADY never low after the first millisecond, 224 records equal to the model's | no message lost, no backpressure after the first millisecond | `make test-one TEST=aid_full_rate` |
| Aiding that goes stale, returns and is disabled, GPS slot in its pull-in | each event moves the committed carrier rate by exactly the filter's own change of F (12.1, -5.8 and -4.6 Hz) against an aid of 2.1 kHz, one AID_STALE interrupt | bumpless | `make test-one TEST=aid_stale` |
| Aiding drops and re-arm | each drop case counted by its reason with one error record of code 9; after a disable and an arm, 10 messages of the old satellite and 2 of the idle generation all GEN drops, 3 IDLE drops while idle, no aid on the new generation before its own messages | none applies | `make test-one TEST=aid_drops`, `make test-one TEST=aid_rearm` |
| Clone of an aided slot during 4 rpm roll | phase lock 9.15 ms after the target starts, its first commit aided from the copied record, every record equal to the model's | 20 ms | `make test-one TEST=aid_clone_roll` |
| Reset in mid-stream on the aiding port | TREADY first high 52 cycles after the reset's release, the first beat taken in that cycle, the message for the now idle slot dropped and counted, the aided records after it equal to the model's | as the inertial aiding section states | `make test-one TEST=aid_reset` |
| Fixed-point loss of the front end against floating point at 45 dB-Hz | 0.08 to 0.12 dB | 1.5 dB | `make test-one TEST=py_bounds` |
| Front end with blanking and notching off | every ring sample of the four antennas equal to the reference model's and to release 1.0's, 26 cycles later, apart from the first 4 GPS and 7 GLONASS band samples, which run on the mixers' reset word (1.5 ms) | bit-exact, shifted by the stated latency | `make test-one TEST=track_dfe_off_exact` |
| Tone 30 dB above the input noise | engaged 0.67 ms (GPS band) and 0.59 ms (GLONASS band) after the first strobe, 66.5 and 65.6 dB at the tone at 1 ms; C/N0 loss 12.4 dB (GPS) and 8.6 dB (GLONASS) against 12.0 and 9.3 dB for the floating-point notch on the same input, of which the 4-bit quantization error of the input alone costs 5.5 and 7.3 dB, with the AGC at a 10 % target changing the gain word between 458 of 463 reads one AGC window apart | engage and 30 dB within 1 ms, loss within 1 dB of the floating-point notch | `make test-one TEST=track_dfe_tone30` |
| Tone 20 dB above the input noise, 45 dB-Hz, with the AGC's tone setting (AGC_TARGET 180 and AGC_DEADBAND 40, written when section 0 engages) | C/N0 loss 2.35 dB (GPS) and 1.59 dB (GLONASS) with the notch, the whole signal with the notch off, 2.31 and 1.66 dB for the floating-point notch; the gain holds still over the C/N0 span, the tone at 6.4 LSB, and the 4-bit quantization error alone costs 1.24 dB (GPS) and 1.45 dB (GLONASS) | 3 dB | `make test-one TEST=track_dfe_tone20` |
| The same tone with the AGC at the setting of the other front-end tests (10 % target, dead band 7) | C/N0 loss 4.08 dB (GPS) and 2.54 dB (GLONASS), 4.15 and 2.63 dB for the floating-point notch; the gain word changes between 453 of 463 reads one AGC window apart, the tone at 5.5 LSB, and the quantization error alone costs 1.53 and 1.86 dB | given beside the row above | `make test-one TEST=track_dfe_tone20_default` |
| Pulses of 10 us at 10 % duty, 40 dB above the noise, blanked | C/N0 loss 1.12 to 1.19 dB (GPS) and 1.13 to 1.16 dB (GLONASS) | 1.5 dB | `make test-one TEST=track_dfe_pulses` |
| Tone 30 dB and the pulse train together | tone attenuated by 70.6 dB over 2 ms of pulses | 24 dB | `make test-one TEST=track_dfe_tone_pulses` |
| Front-end fields changed while samples run (notch modes, frequencies, radius, step, thresholds, the blanker and a mixer word, at random times) | 114 changes over 3.5 ms, 104,896 ring samples of each antenna equal to the model's, BLANK_COUNT equal to the model's | bit-exact | `make test-one TEST=track_dfe_changes` |
| Reset of the front end in mid-traffic, first access after it | 35,904 ring samples before and 24,000 after the reset on each antenna equal to the model's | bit-exact | `make test-one TEST=track_dfe_reset` |
| Notch section at its limits (pole radius, step, frequency at plus and minus half the input rate, saturation, blanked samples, mode changes) | 123,197 outputs per seed equal to the section's model, 3,470 saturated, 2,672 blanked, 735 mode changes, 2 seeds | bit-exact | `make test-one TEST=unit_notch` |
| Fixed-point error of the loop arithmetic against floating point, and the loop and C/N0 arithmetic on phase-true prompts | 28 of 28 checks within their bounds | | `make test-one TEST=py_loop_bounds` |
| Code chips of GPS PRN 1 to 37 and the GLONASS code | every chip checked, 38 of 38 codes | | `make test-one TEST=py_codes` |
| Aiding intake, random stream with bad framing, dead slots, stalls of the loops and a reset in mid-stream, against a cycle model of the inertial aiding section | no mismatch of TREADY, level, drain port, generations, counters or drop pulses in 2 seeds of 150,000 cycles; every line and branch of lmk_aid reached | | `make test-one TEST=unit_aid` |

### Loop campaigns

The loop campaigns were measured on the closed-loop bench, which drives the loop RTL from an engine fed by band samples generated from truth.
The bench takes that engine from the shared reference model.
`make loop-targets` was run as one command on the final loop RTL, with the aiding port and the averaging weight of 1/(V + 1) (`879c7b3`), one campaign at a time (LOOP_JOBS=1) beside the top-level C/N0 runs; its queue, sigma, change, pull-in, C/N0, noise, probe, share, loss, slip, step and noiseless campaigns ran to their end and give the loop rows above.
Its aided campaign, its fixed-point bounds (28 checks) and its two top-level transmission-time runs were run again on `2b82b06` from the bench and list that the target builds (`+FULL +ONLY=aided`, and `scripts/run_tests.py --list dv/tests/loop_targets.txt`), and all pass with the figures above and below; the command as a whole fails on the C/N0 campaign at 25 dB-Hz.
In the aided campaign the phase-lock flag is off on 18 % of the dumps at 30 dB-Hz (2,994 of 16,424 over the 50 runs), and 22 runs end on a dump without phase lock, so the lock flag is weak at that level even where no slip or loss occurs.
The top-level transmission-time runs of `make loop-targets` pass on the final design in the simulator, with the same figures as the earlier run: `sim_target_ttime` reads GPS 0.268 ns and GLONASS 0.825 ns peak in the noiseless steady state, and `sim_target_ttime_sigma` a standard deviation of 2.352 ns (GPS) and 4.501 ns (GLONASS) at 45 dB-Hz, with the band-sample mapping of the front end's new fixed latency.

C/N0 estimate (mean reading in dB-Hz) against the truth, closed loop, by integration length:

| Truth | GPS 1 / 5 / 10 / 20 ms | GLONASS 1 / 5 / 10 / 20 ms |
| --- | --- | --- |
| 25 | 21.6 / 23.4 / 21.2 / 25.8 | 17.2 / 23.0 / 25.5 / 17.7 |
| 30 | 29.1 / 29.2 / 31.4 / 29.0 | 29.7 / 29.6 / 30.1 / 29.0 |
| 35 | 35.2 / 34.2 / 34.6 / 33.5 | 35.7 / 34.3 / 34.3 / 36.5 |
| 40 | 39.9 / 38.5 / 38.8 / 38.8 | 39.6 / 40.2 / 40.5 / 38.6 |
| 45 | 45.1 / 43.8 / 45.7 / 45.5 | 45.0 / 44.5 / 44.6 / 46.0 |
| 50 | 49.6 / 50.0 / 48.7 / 50.0 | 49.3 / 49.5 / 51.0 / 50.6 |

The readings are averaged from the 41st dump at the length on (600 ms at 1 and 5 ms), over 60 dumps at 10 and 20 ms.
Every run is one seed, and a single run's mean spreads by a few tenths of a dB.
At 25 dB-Hz the estimator alone reads within 1.3 dB of the truth at every length on phase-true prompts (`make test-one TEST=py_loop_bounds`), while the closed loop slips in the five runs that read low (GPS 1 ms 2 half cycles and 10 ms 18, GLONASS 1 ms 24, 5 ms 99 and 20 ms 9) and holds phase and power lock on none of the dumps of their last 200 ms, so the prompt holds less than the signal's power.
Of the other runs at 25 dB-Hz, GPS 20 ms and GLONASS 10 ms slipped no half cycle and read within 1 dB, and GPS 5 ms read 1.6 dB low with 200 half cycles.
The loop section states no profile for 25 dB-Hz, so the campaign keeps its profiles.

| Check | Figure | Target |
| --- | --- | --- |
| Test list | 136 entries on coverage builds, all passing, none listed as a known issue; the CI run took 34 minutes on eight cores, with the proofs and the mutants beside the test list | `bash .ci/run` (coverage run) |
| Line and branch coverage of the RTL | 98.6 % of lines and 97.1 % of branches, every unit at 93.8 % or more of both (the aiding intake 100 % and 100 %, the attitude unit 100 % and 99.3 %, the front end 99.6 % and 98.8 %, the loop 96.7 % and 95.9 %, the time base's branches the lowest); 66 of 70 cover points hit and the other four listed with their reasons in `dv/coverage/cover_points.txt` | `bash .ci/run` (the same checks as `make coverage`) |
| Formal proofs | 28 proofs, all full proofs by k-induction or PDR: ring replay of both bands, round timing and overruns, slot loads, the request sequencer's commit bound (200 cycles), the bank's shared-access bound (48 cycles), record order and no duplication with the source grant bounds (5 and 13 cycles), the code generator's grant bound (13 cycles) and response latency, the aiding intake's ready rule, level, exits and drain bound, the blanker's window flags and the DC removal's shift, and seventeen proofs of mutants equal to the design; 28 of 28 pass in the CI run, the aiding intake's by PDR in 1,767 s beside the list (about 6 minutes alone), which is why its limit is an hour | `make formal` (in the CI run) |
| Mutants | 135 rows across all thirteen units (at least ten in the scheduler, engine, loop, bit synchronization, record unit, search, front end and attitude unit, six in the code generator, time base, register file and snapshot, five in the aiding intake with six more on the loop's aiding lines; 92 in control logic): 116 killed, 17 proved equivalent, 2 waived with their reasons, none surviving | `make mutants` (in the CI run) |
| Equivalence of each unit's synthesized netlist with its RTL | 13 of 13 proved on the final RTL, the SRAM macros compared at their pins (see below) | `make equiv` |
| Elaboration with the chip rules | no latch, loop, undriven or multiply driven net | `make elab` |

### Equivalence

Every unit's synthesized netlist was proved equal to its RTL by `make equiv`, with the SRAM macros compared at their pins, in one run on `8c188ea`, whose RTL is that of `4114a69` (four threads, with no other run on the machine):

| Unit | Cells | Result | Seconds |
| --- | --- | --- | --- |
| lmk_dfe | 67,347 | proved | 39 |
| lmk_cgen | 2,137 | proved | 1 |
| lmk_tbase | 8,666 | proved | 4 |
| lmk_rec | 9,137 | proved | 6 |
| lmk_sched | 200,914 | proved | 77 |
| lmk_corr | 35,870 | proved | 24 |
| lmk_csr | 21,607 | proved | 14 |
| lmk_loop | 79,513 | proved | 43 |
| lmk_bsync | 71,565 | proved | 27 |
| lmk_snap | 7,058 | proved | 9 |
| lmk_acq | 86,591 | proved | 29 |
| lmk_att | 74,009 | proved | 43 |
| lmk_aid | 3,963 | proved | 2 |

The row of lmk_bsync is from before `c532da6`; its netlist on `c532da6` (71,538 cells) was proved by `make equiv EQUIV_UNITS=bsync`, with no time recorded, and its routed netlist by `make pnr`.

### Synthesis

Synthesis runs at the slow corner (1.08 V, 125 C) against a 12.5 ns clock.
The slack is given twice: by the synthesis tool's layout estimate, which is its own verdict on the clock, and by its timing of the mapped netlist before placement.
Each unit is synthesized alone against the unit constraints (`syn/lmk_unit.sdc`), which leave an output 1.75 ns and give an input what a registered neighbor leaves, so a unit that meets alone keeps its boundary inside the whole design.
Every row below comes from one run of `make synth-top` on `4114a69`, which synthesizes each unit with `make synth-<unit>` and then the whole.
A second run on `8c188ea`, whose RTL is that of `4114a69`, gave the same figures, and the paths between units given below are from its report.

| Unit | Cells | Slack by the estimate | Netlist WNS / TNS | Target |
| --- | --- | --- | --- | --- |
| lmk_dfe | 67,347 | +0.08 ns | -2.35 / -191.5 ns | `make synth-dfe` |
| lmk_cgen | 2,137 | +0.85 ns | +1.40 ns | `make synth-cgen` |
| lmk_sched | 200,914 | +0.01 ns | +0.60 ns | `make synth-sched` |
| lmk_corr | 35,870 | +0.07 ns | -1.42 / -51.7 ns | `make synth-corr` |
| lmk_tbase | 8,666 | +0.04 ns | -1.33 / -14.3 ns | `make synth-tbase` |
| lmk_rec | 9,137 | +0.55 ns | +0.83 ns | `make synth-rec` |
| lmk_csr | 21,607 | +0.22 ns | +1.07 ns | `make synth-csr` |
| lmk_loop | 79,513 | +0.005 ns | -2.06 / -344.3 ns | `make synth-loop` |
| lmk_bsync | 71,565 | +0.01 ns | +0.18 ns | `make synth-bsync` |
| lmk_snap | 7,058 | +0.37 ns | +0.33 ns | `make synth-snap` |
| lmk_acq | 86,591 | +0.19 ns | +0.64 ns | `make synth-acq` |
| lmk_att | 74,009 | +0.14 ns | -2.07 / -60.5 ns | `make synth-att` |
| lmk_aid | 3,963 | +0.49 ns | +1.11 ns | `make synth-aid` |
| lmk_top, units kept whole | 1,283,344 | +0.43 ns | -4.59 / -15,961 ns | `make synth-top` |

The bit synchronization changed after these runs (`c532da6`, its read address formed before the hazard check).
`make synth` on `3f7ecd0` gave lmk_bsync 71,538 cells, +0.01 ns by the estimate and +0.15 ns by the netlist timing, and the whole 1,283,326 cells, +0.43 ns by the estimate and -4.59 / -15,969 ns by the netlist timing before repair, still inside the front end's notch sections; the other rows above were not run again.

Every unit drives its outputs from flops, and the front-end pins pass one register at the top.
`make synth-top` synthesizes every unit of `SYNTH_UNITS` once against the unit constraints (the engine and the front end once each), then the top from the units' netlists with each unit kept whole, and times the whole netlist, the paths between units included, against `syn/lmk_top.sdc` at 12.5 ns with 0.25 ns of uncertainty.
Its estimate is the release's figure, because it times the design as it is laid out, from the same unit netlists, and the whole meets the clock with 0.43 ns to spare.
The flat synthesis of the earlier release (-0.78 ns) is no longer run, because it rebuilt the units across their borders into a netlist that no layout takes.
The netlist timing is before repair, with wires taken by fan-out for a die of a million cells, so paths inside a unit time longer in the whole than alone, and its worst path (-4.59 ns) lies inside the front end's notch sections.
The report's section `between` lists the 1,000 worst paths through the top's own nets, up to +1.53 ns; paths that run inside the front end's notch sections head it (-1.95 ns).
Of the paths between units in it, the worst runs from the front-end pin register into the time base's event tags (+0.09 ns), then from the register file into the loop's lock margins (+0.16 ns) and into the front ends' AGC window counts (+0.95 ns), and from the scheduler into the engines' NCOs (+1.35 ns).
The section gives one path for each endpoint, its worst, so a path between units into an endpoint whose worst path runs inside its unit is not shown; the record unit's drop counters (-1.18 ns) and the notch sections' tone sums are such endpoints, and no path between units into them is timed here.
No path from `m_axi_bvalid_i` or `m_axi_bresp_i` is among them; a rerun of the same synthesis with a report of those ports added gave +2.89 ns at worst, into the record writer's unissued count.

Paths between units were mended in the RTL where the netlist timing of the whole missed, at `da0e29f` and at `2b82b06`:

| From | To | Netlist slack before | At `4114a69` | Change |
| --- | --- | --- | --- | --- |
| register file | time base, PPS edge sum (`pps_next_q`) | -3.00 ns | +1.53 ns or more | the sum takes the period from a copy one cycle behind |
| register file | time base, periodic TIC sum (`periodic_next_q`) | -2.31 ns | +0.48 ns or more | as the PPS sum |
| front-end pin register (`master_strobe_q`) | time base, event tags | -2.27 ns | +0.09 ns | a tag is kept as N - 2 and the strobe, and formed where it is read |
| scheduler's round count | engines, NCO code sums (`u_nco.const_before_q`) | -1.52 ns | +1.53 ns or more | the partial sums are formed in every cycle and the constants load on a copy of the prepare pulse |
| register file | time base, TIC backlog and miss pulse | -1.51 ns | +1.53 ns or more | the misses only pick among next backlogs formed from the backlog alone |
| register file | front end, AGC step | -1.21 ns | +1.20 ns or more | the target and dead band are copied in the window's last cycle and compared with the published count in the next (`5fab701`) |
| time base, TIC sample (`tic_sample_q`) | attitude unit, walk's gap flag (`u_walk.gap_q`) | -1.65 ns at `2b82b06` | +1.53 ns or more | the walk copies the TIC sample and forms its difference from the previous one in three registered parts in every cycle, so the start only compares them (`156d0ae`) |
| register file (DC_SHIFT) | front end, blanker count (`u_blank.count_q`) | -0.43 ns at `2b82b06` | +1.53 ns or more | the DC estimate is shifted by the previous step's shift, and the window end is looked up from one flag per window length (`0926166`, `fe393a6`) |

The PPS and TIC periods now act one cycle later, which the Timebase section restates, and no other latency moved.
On the changes, `unit_corr` (seeds 1 and 2), `unit_sched` (seeds 1 to 3), `unit_dfe` (seeds 1 to 6), `track_words`, `track_all48`, `sim_track_nco_sum` and the top-level tests of the time base and registers pass, and the whole test list runs on them in CI.

The dump and latch merges at the top pick their round-robin winner on one-hot words, because with the index arithmetic of the release the latch merge's own grant path was 1.26 ns short by the netlist timing of the whole.

### Layout

The layout and its figures are in `syn/pnr/README.rst`.
A release is laid out by `make synth` and then `make pnr`, from a clean checkout.
The whole design is far past 40,000 cells, so `make pnr` lays it out unit by unit: every unit alone as a block, from one config and one SDC, two flows at a time, each proved equal to its RTL after the route, and then the netlist of `make synth` through `sys_reg_reset` at gate level from unknown values.
It fails on any unit that misses a figure or could not be measured, and refuses to start without a passing `make synth` of the same commit, with a unit left out of `PNR_UNITS` or with uncommitted RTL or settings.
The unit grid stops at Metal5 (TopMetal1 in the units of `LMK_TOP_LAYER_UNITS`: the loop, the bit synchronization and the aiding intake) and leaves TopMetal1 and TopMetal2 to the top.

On a clean checkout of `3f7ecd0` on eight cores, `make synth` passed in 3 minutes and `make pnr` in 28 minutes.
Every unit is routed with no unrouted net, no DRC fault from the router and no antenna fault, with both supply nets joined, was timed at 12.5 ns with 0.25 ns of uncertainty and both delays on every port, and meets setup, hold, recovery and removal at both corners; every routed netlist is proved equal to its RTL.
The thinnest margins are the loop's setup at the slow corner (+0.062 ns) and the bit synchronization's hold at the fast corner (+0.023 ns).
The netlist of `make synth` passed `sys_reg_reset` with every control output known on all 19,558 cycles after reset.
The top's own cells (the front-end pin registers, the reset synchronizer, the dump and latch merges and the strobe error edge, 19,065 cells) and the wires between the units are not laid out by `make pnr`; `make synth` times them with the units' netlists.

The layout of the top from the routed units, with its own cells between them, is kept outside `make pnr`.
The top layout (`make pnr-top`, 26 blocks on a die of 97.2 mm2, from the units at `da0e29f`) places its blocks from their sizes and reaches the global route in 15 minutes, but does not complete there: the wires between the blocks overflow the tracks over them (10.8 million tracks of overflow in the first routes, 7.7 million after five congestion iterations), because over a block only TopMetal1 and TopMetal2 are free and each unit's pins were placed without regard to its neighbors.
Before the global route, the clock tree reaches its 1,792 sinks with 2.48 to 5.48 ns of latency, setup misses by 3.05 ns on placement estimates and hold is met at +0.020 ns, and the top's netlist after the clock tree was proved equal to its RTL with every unit a black box.
The routes, the router's DRC, the antennas, the TopMetal1 check, the extracted slack at both corners, the proof of the routed top and the PDK's DRC of the top are therefore not measured, and `syn/pnr/README.rst` gives what the units' layouts must change.
The aiding intake is in `PNR_UNITS` and has a place in the top's small column, but the top layout has not been run with it.
On `4114a69` the netlist of `make synth-top` passed `sys_reg_reset` from unknown values with every control output, the aiding port's TREADY included, known on all 19,558 cycles after reset (`make gatelevel-synth`), and the top module with the thirteen routed units passed `sys_reg_reset`, `sys_reg_rw_random` and `track_tic_dump` the same way (`make gatelevel-units`); the routed engine and code generator pass their unit benches (`make gatelevel-engine`, `make gatelevel-cgen`).

## Known issues

Tests that fail and stay in the list are also named in `dv/tests/known_issues.txt`, which CI reads.

| Item | Reason |
| --- | --- |
| Whole-design synthesis | the whole with each unit kept whole meets the 12.5 ns clock by the estimate (+0.43 ns, `make synth-top` on `4114a69`), and the paths between units and the top's own registers that its report shows meet by the netlist timing (+0.09 ns at worst), while a path between units into an endpoint with a worse path inside its unit, such as the record unit's drop counters, is not shown; the worst path inside a unit is in the front end's notch sections (-4.59 ns), and the netlist of the whole has not been repaired or laid out |
| Layout of the top | `make pnr` lays out the units alone, as the block is past 40,000 cells, so the top's own 19,065 cells (pin registers, reset synchronizer, dump and latch merges) and the wires between units are timed only by `make synth` and not from a layout; the top from the routed units (`make pnr-top`, outside `make pnr`, from the units at `da0e29f`, without the aiding intake) does not complete: it places its blocks and reaches the global route, where the wires between blocks overflow the tracks over them (7.7 million tracks of overflow after five congestion iterations), because over a block only TopMetal1 and TopMetal2 are free, each unit's pins were placed without regard to its neighbors, and the unit constraints leave the wires between units no share of the cycle (outputs up to 2.75 ns after the clock, inputs taken at 2.0 ns); the routes, router DRC, antennas, TopMetal1 check, extracted slack at both corners, the routed top's proof and the PDK's DRC of the top are not measured (`syn/pnr/README.rst`) |
| PDK DRC of the unit layouts | the PDK's DRC deck (`make drc`) ran on earlier layouts of the code generator, the time base and the register file and found density and coverage markers alone, as expected without metal fill; it was not run on the layouts of `make pnr` on `3f7ecd0`, so a fault that the router's own check misses may remain in them |
| Layout cell views | the router reads the stock flow's views of the kit's standard cells (library revision 0.1.3, TopMetal1 pitch 2.28 um in its technology LEF), while synthesis, the proofs and the gate-level runs read the PDK's own (revision 0.1.4, pitch 3.28 um); the difference in timing and in the TopMetal1 routes of the loop, the bit synchronization and the aiding intake has not been measured |
| Attitude state in flops | the per-slot phases and rates (3,888 bits), the per-pair half-cycle states (2,880 bits) and slip histories (2,988 bits) of lmk_att are held in flops, each array under the 4,096-bit size of a macro, so most of the unit's 14,490 registers are state |
| Scheduler context in flops | the twelve context banks (27,648 bits) are held in flops, about 16 % of the cells outside the engines; two 64 x 64 macros a bank would hold them |
| C/N0 at 25 dB-Hz | the closed-loop mean reads 2.0 to 7.8 dB low at 25 dB-Hz at GPS 1 and 10 ms and GLONASS 1, 5 and 20 ms (best figures in the table above, `make loop-targets`), so the C/N0 campaign fails on those points; the estimator alone reads within 1.3 dB of 25 dB-Hz at every length on phase-true prompts (`make test-one TEST=py_loop_bounds`), and each of the five low runs slipped (2, 18, 24, 99 and 9 half cycles) and held no lock over its last 200 ms, so the loss is the loop's and not the estimator's; from 30 dB-Hz up every length reads within 2 dB on the campaign's seed 1, while seeds 2 and 3 of the same campaign (`+ONLY=cn0 +SEED=<n>`) read GPS 20 ms at 30 dB-Hz 18.1 dB-Hz on seed 3 after slips, and every other point from 30 dB-Hz up within 2 dB |
| C/N0 after a length change at the top level | `sim_loop_cn0_lock_5ms` passes in the simulator on seed 1, but only just: slot 15, moved from 1 ms to 5 ms on a bit edge at 45 dB-Hz, reads 39.5 to 43.0 dB-Hz from its third to its 36th dump at 5 ms and comes within 2 dB 37 dumps after phase lock (43.07, 43.14 and 43.25 dB-Hz), while slot 14 does so from 6 dumps; the closed-loop bench with the same change settles by 17 dumps (GPS) and 34 dumps (GLONASS) in all but one of 40 runs (`make loop-targets`, change campaign), and the magnitudes of slot 15's 5 ms prompts change from dump to dump more than white noise gives (lag-one correlation about -0.5 over the few dumps logged), so a part of the top-level signal path at 5 ms is still not understood; the test now loads the GPS ring near 4 LSB of noise (shift 13), because the track bench's shift of 11 saturates it (about 16 LSB rms against -8 to 7) and reads 1 to 2 dB low already at 1 ms, and the other top-level tracking tests keep the shift of 11 |
| `make test-full` | run on `2b82b06` (three at a time, beside other runs): `sim_loop_host_closed`, `sim_loop_pull_in`, `sim_loop_gps_bitsync`, `sim_loop_gps_bitsync_short`, `sim_loop_low_cn0`, `sim_loop_signal_loss_1ms_full`, `sim_loop_signal_loss_20ms_full` and `sim_loop_cn0_lock` pass (440 to 2,321 s each), `sim_loop_glo_meander` and `sim_loop_glo_meander_short` fail (see the GLONASS meander above), and `track_att_roll_full` did not finish: it had reached about 277 ms of its 0.8 s when it was stopped after 105 minutes, so the uneven and skipped TICs at full length are not checked at the top level; the attitude unit's walk changed after this run (`156d0ae`), and `track_att_roll` passes on it |
| GLONASS meander at full length | `sim_loop_glo_meander` of `make test-full` fails: over 520 ms slot 22 decodes 36 of its 48 symbols right and 12 wrong, and `sim_loop_glo_meander_short` 2 of 4 wrong, while every record and loop word equals the model's and the bit and meander edges and the time mark are found; the slot, armed 10 Hz off on the pull-in profile, is moved to 20 ms by the bit synchronization about 40 ms after the arm, with about 3.4 Hz of the offset pulled in, because a declared bit edge commits the length with no lock condition, and its phase error then stays above a quarter cycle for six 20 ms dumps, where the ambiguity count turns the symbols of epochs 1560 to 1679; the 1 ms FLL hand-off, set within about ten dumps of the start, adds to this, and a hand-off that also waits for two prompt angles in a row within 1/16 cycle passes both runs, but on the closed-loop bench it keeps the FLL on at 1 ms up to the length change at 30 dB-Hz, where the C/N0 campaign then loses about 4 dB to slips (GLONASS 10 ms seed 1 and 20 ms seed 2), and a rule on the mean of the two angles keeps the campaign but no longer mends the meander, so neither is in the design; the 35 ms run in the test list (`loop_glo_meander_quick`) passes, and the GPS bit synchronization runs end without phase lock too (48.7 and 36.8 dB-Hz) though their symbols are right |
| Attitude run at full length | `track_att_roll_full` runs 8 TICs, while its planted slip, disabled slot, new clone and offset write sit at TICs 11 to 17, so at full length it checks only the geometry, the uneven spacing and the skipped TIC; it did not finish in its last run (277 ms of 0.8 s after 105 minutes on a loaded machine) |
| C/N0 reading after a loss | the lock flags clear within the bound, but the C/N0 reading falls slowly: at 20 ms it stays at 24.8 to 25.5 dB-Hz over the 300 ms watched after the signal goes, against about 17 dB-Hz for noise alone, and at 1 ms it stays above 26 dB-Hz for about 140 dumps after both flags cleared (`sim_loop_signal_loss_20ms_full` and `sim_loop_signal_loss_1ms_full` of `make test-full`, from the model's trace, which the records equal); the tests check the flags only |
| Loop-target figures | `make loop-targets` fails on the C/N0 campaign at 25 dB-Hz (above); its other campaigns pass, the aided campaign, bounds and transmission-time runs on `2b82b06` and the rest on `879c7b3`, whose loop RTL is that of `2b82b06` |
| Mutants that no test can kill | rows 3 and 129 are waived with their reasons in `dv/mutants/waivers.csv` (row 129 on its reasoning alone), and rows 4, 47, 49, 73, 94, 96, 102, 106, 113, 118, 127, 139, 145, 146, 152, 157 and 158 are proved equivalent by the proofs named in `dv/mutants/equivalent.csv`; rows 45, 71, 72, 111 and 150 left the table because their lines are gone, and row 140 because it does not build |
| Code loop settling | the slow DLL integrator that removes the rounding bias settles with a time constant of about 4.5 s, so the mean code error at 45 dB-Hz reaches 18 ns (GPS) and 34 ns (GLONASS) over 500 ms while the standard deviation stays within the target |
| A refused loop commit for a slot disabled with its dump still queued | raises an error record and the refused flag, as the connections section states (design review R4-10) |
| Bit synchronization corners | the three corners (a mode commit across the epoch wrap, a re-arm with a commit in flight, a full symbol record queue) are checked in the unit testbench; only the first is reached at the top level |
| CI time on a machine of two cores | estimated at 106 to 117 minutes from per-step CPU times before the front-end, attitude and 5 ms C/N0-at-lock tests joined the list, which add about 40 minutes of one core, so a run on two cores may pass the 120-minute limit; not measured as a whole run on two cores |
| Record sequence wrap | after 2^32 dropped records the host sees a repeated sequence number, the 32-bit limit of the records section |
| Error code 7 | a dump dropped by a full loop queue reaches the record unit only in the record proof and the loop's unit testbench, because the budget keeps the queue from filling at the top level |
| Sticky flags not reached at the top level | FAULT needs a double-bit error in the slot context, which no pin can plant, and RESYNC_LOST cannot arise from the pins because every round replays the newest block; both are checked in the scheduler's unit testbench only |
| Scheduler unit testbench start state | the scheduler's unit testbench starts from zeroed state; the random start state is checked at the top level in the simulator only (sim_sys_random_start) |
| Attitude differences after a slot starts | the first dump of a new or cloned slot steps its carrier by the whole of one prompt angle, which the other satellites' cross-correlation puts up to 0.04 cycle apart between the two slots of a pair in the roll test, and the PLL takes time to work that off, so `track_att_roll` holds the differences to the 0.02 cycle target only from 15 ms after the clones (TIC 14 of 19) on the attitude profile of the attitude section; with the pull-in profile the FLL also leaves up to 1.5 Hz that the 15 Hz PLL works off over about 100 ms; the full-length run of `make test-full` has not been run with this test |
| C/N0 loss with a tone 20 dB above the noise | the 3 dB target is met only once software widens the AGC's dead band (the tone setting of the front-end section); with a dead band of 7 around a 10 % target one gain step carries the top-bin count across the band, the gain toggles in almost every window, the 0.5 dB modulation of the tone passes the notch, and the GPS band loses 4.1 dB (`track_dfe_tone20_default`), of which the quantization error of the input accounts for 1.5 dB; the AGC does not change its setting by itself when a section engages |
| Aiding intake ledger not proved | the proof `lmk_aid_intake` shows the ready rule, the FIFO level, single exits and held, checked drain writes with their bound, but not that no message is lost, duplicated or reordered: the checker's chosen-message properties stay out of it, because PDR left the bits of the drain write undecided after 20 minutes even on a copy with a FIFO of four messages (see `formal/README.rst`); the order and contents are checked in simulation by the top-level ledger of `dv/tb/lmk_aid_props.sv` and by `unit_aid` |
| Arming from truth during roll | the search bench's arm from truth during the roll (`truth` of `lmk_acq_bench`, used by the clone-during-roll tests and the aided clone) takes the carrier and code phases of the rolling antenna but the carrier and code rates of the body, without the antenna's motion (up to 3.3 Hz at 4 rpm on the 3 m body, scaled by the sine of the satellite's angle off the roll axis), so those slots start with that rate error and the loop pulls it in; the attitude test's sources take their rate from the roll's truth |
| Loop timing margin | the loop with the aiding port meets the clock by 0.005 ns on the synthesis estimate (`make synth-loop`) and by 0.062 ns at the slow corner in its own layout (`make pnr-unit UNIT=loop`), and its netlist timing before repair misses by 2.06 ns, so a small change of the loop can take it past the clock |
| Single C/N0 readings | the mean reading meets the 2 dB of the loop section, but about 12 % of single readings 40 pairs after a restart lie outside 2 dB at 45 dB-Hz and 5 ms on phase-true prompts (`make test-one TEST=py_loop_bounds`), so software that acts on one reading sees that spread |
| Mutant script | `scripts/mutants.py relocate` moves a row to any single line with the same text, even with other lines around it, and a row that names a seed missing from the test list stops the whole run at its baseline; the mutant run takes every test in the simulator, while the list runs most of them in Verilator |
| Front-end bench stimulus | the AGC runs of `unit_dfe` now draw samples from three or four steps so that every offset reaches the top histogram bin in both simulators, so the narrowest sample spreads (one or two steps) are no longer driven |
| Release equality at the start | with both features off the first 4 GPS and 7 GLONASS band samples after reset differ from release 1.0, because a mixer word written before the first strobe takes effect 16 samples after the first of the eight zero samples ahead of sample 0, as the mixer rule states |

## Repository layout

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
