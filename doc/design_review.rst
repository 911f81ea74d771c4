Design review
=============

The cases DR-1 to DR-10 were worked through the design before its RTL was written, and R2-1 to R2-6 came from a second pass over it.
R3-1 to R3-3 were found by the tests and are kept here because they changed the design.
R4-1 to R4-11 came from working cases through the specifications of the loops, bit synchronization, snapshot, search and clone before their tests ran.
R5-1 to R5-8 were found by the closed-loop campaigns, the top-level tests and the proofs after every unit ran at the top level, and are kept because they changed the design or its specification.
LW-1 to LW-5 concern the later features. LW-1 changed the targets of the notch at 30 dB, LW-2 and LW-3 the aiding port's clone and generation rules, LW-4 the notch sections' rule for a blanked sample, and LW-5 the slip test of the attitude unit.
Each row gives the failing case, its severity, the fix and the test or run that covers it.
Tests are named as they are run.
A test of the test list runs alone with ``make test-one TEST=<name>``, a longer run is named with its make target, and a proof is named with ``make formal`` and its harness.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The engine stored every context word, so a shadow or host write between its load and store was lost. A late scrub write could roll an NCO back a block.
     - high
     - Every word has one writer. The engine stores state words only, and the scrubber's read, correct and write is atomic and skips the state words of held slots.
     - unit_sched (host contention with loads, stores, fixes and the scrubber), sim_track_dr1_offsets, track_words
   * - DR-2
     - Loop and bit-sync updates shared one shadow, so one writer's fields applied at the other's epoch. The late cutoff was defined two ways.
     - high
     - Two shadow channels with their own target, request and applied numbers and one owner each, an atomic commit, refusal of a commit into a pending channel, and one cutoff, the per-round copy on cycle 190.
     - sim_track_update_epoch (BVALID on round cycles 190 and 191 for all four phases and both bands), sim_track_dr1_offsets, unit_sched (copy-cycle cutoff, a commit into a pending channel refused)
   * - DR-3
     - After reset the context held random data, so most words decoded as uncorrectable and idle slots faulted.
     - high
     - The scheduler writes zero codewords into every word before any slot access is accepted.
     - sim_sys_random_start (every register and slot word at its reset value after a random two-state start), sys_init_first_access, unit_sched (no ready and no load before the 32 initialization cycles, every word zero after them, from a zero start state only)
   * - DR-4
     - A negative code step on an epoch sample wrapped the chip back and raised the epoch twice, giving a one-sample dump and a 1 ms error.
     - high
     - The code phase is one unwrapped number, steps borrow from the epoch count, an epoch is raised only past the last one raised, and a step is at most one chip.
     - unit_corr (code steps across the wrap), sim_track_code_steps
   * - DR-5
     - A late arm, a running slot after an overrun and a clone of a stopped source each waited forever.
     - medium
     - A late arm is refused and a missed start returns the slot to idle. After an overrun the NCOs advance over the missed blocks. A clone aborts if its source stops.
     - unit_corr (overrun skip, start missed), sim_track_lifecycle (late arms refused), sim_track_dr5_overrun (strobe stuck high for 70 cycles mid-traffic), unit_sched (clone of a disabled or faulted source aborted), acq_clone_disabled
   * - DR-6
     - A clone inherited a 20 ms integration at an arbitrary epoch and got its first correction after 41 ms.
     - high
     - The clone carries its own initial length and profile and copies the source's bit phase and loop state.
     - unit_sched (target words of a clone, its own length and profile), unit_loop (clone, clone onto 1 ms targets), acq_clone_mid, acq_clone_lock_short (copied loop state against the model), acq_clone_repeat (capture from the store of a repeated GPS block). The 20 ms lock run of make acq-targets (acq_clone_lock_full) locks in 5.20 ms and matches the clone model in every record.
   * - DR-7
     - A GLONASS slot at 20 ms with the meander in place cancelled its own totals.
     - medium
     - The engine wipes the meander once its phase is known, and the loop combines partial and remainder by sign agreement.
     - unit_corr (meander wipe), unit_loop (split-bit combining with and without a sign flip), loop_glo_meander_quick
   * - DR-8
     - At 1 ms and 35 dB-Hz noise stepped the ambiguity count, and the loop ended half a cycle off.
     - high
     - Dynamic profile with 5 ms bit-aligned integrations, a discrete-domain third-order filter and the ambiguity count only at 4 ms or more.
     - sim_loop_low_cn0_short (1 ms at 35 dB-Hz with the ambiguity bit set, the count stays 0), unit_loop (third-order filter arithmetic, 10 g step), the step and slip campaigns of make loop-targets
   * - DR-9
     - The top level cannot simulate seconds of tracking inside the test budget.
     - medium
     - Short top-level runs for bit-exact results, and long loop runs around the engine model.
     - unit_loop_closed and the campaigns of make loop-targets (the loop RTL around the bench's engine model), the short top-level runs of the test list (track_all48 and the sim_loop_* tests)
   * - DR-10
     - A TIC on the first sample of a GPS block is latched only after the block completes and is processed, later than the plan's bound.
     - low
     - The latch window is four rounds plus the GPS filter latency, and the TIC closes on that bound.
     - unit_corr (TIC on first and last sample), sim_track_tic_dump
   * - R2-1
     - A slot armed with the pull-in profile could not reach the dynamic profile, because the profile was in no shadow channel.
     - high
     - The profile is a field of the mode channel, and every dump carries the profile in effect.
     - unit_corr (mode update with a new profile), sim_track_update_epoch
   * - R2-2
     - A re-armed slot inherited the previous satellite's pending update and queued dumps.
     - high
     - Arming clears both request numbers, the start clears both applied numbers, and a four-bit generation counts arms and is carried in every dump and latch.
     - sim_track_lifecycle, loop_rearm_queued and sim_loop_rearm_queued (re-armed while its old dump and commit are queued in the loops)
   * - R2-3
     - One slot that stopped before its latch kept its TIC open and every later TIC was skipped.
     - high
     - A TIC closes a fixed time after its sample and its record marks the slots that did not latch.
     - sys_tic_missing_slot (a slot disabled after the due strobe, one TIC record that marks it), sys_tic
   * - R2-4
     - A clone captured just before a code epoch missed the source's epoch, its ms-in-bit step and its update.
     - medium
     - The capture moves to the next write-back when the one-block advance would cross an epoch (tracking section, Clone).
     - unit_sched (postponement on an epoch crossing, on exact equality and on a pending epoch), acq_clone_cross, acq_clone_pending, acq_clone_negative
   * - R2-5
     - A TIC just after a backward code step latched the ms-in-bit of the last epoch raised with the code phase of the epoch before, 1 ms off.
     - high
     - The latch reports the ms-in-bit of the current epoch count, one less while behind is set.
     - unit_corr (TIC on the epoch sample of a backward step), sys_tic_behind and sim_sys_tic_behind (one TIC on the epoch sample of a backward step of 0.75 chip and three or four band samples after it, on two GPS and two GLONASS slots, measurement records bit-exact against the model)
   * - R2-6
     - Late write responses after a ring restart advanced the new write index over records that were never written.
     - high
     - A restart completes only after every issued burst has its response. Those responses never move the new index, and their records count as dropped.
     - sys_axi_error, sys_rec_restart_drop (which had classified bursts by their response instead of their issue cycle in its host model), make formal (lmk_rec, write index, stop and restart)
   * - R3-1
     - A master strobe stuck high for 70 cycles shifted the rounds against the block completions for good, and every later round counted a ring overrun and raised the error interrupt although no block was lost.
     - medium
     - A block that completes inside a round waits for the next one, and an overrun is counted only when a waiting block is passed over.
     - sim_track_dr5_overrun, unit_sched (early completion inside a round)
   * - R3-2
     - A host request waiting behind a scrub took the scrub's completion as its own, so a half-word write to an idle slot was answered without reaching the bank.
     - high
     - The shared access's completion goes only to its owner, and only for a valid request within the banks.
     - track_words, unit_sched (host contention), make formal (lmk_sched_host, each request answered once on its own port)
   * - R3-3
     - A GLONASS block completing on cycle 0 of the round begun for a waiting block passed that block over without an overrun count, and a second completion in a round whose first came on cycle 0 was counted although nothing was lost.
     - medium
     - An overrun is counted for every block that no round replays, with the rings taking the block that completes on cycle 0 (tracking section, Rounds and phases).
     - sim_track_overrun_round_edge, unit_sched (completions moved onto cycle 0 and extra completions in a round), make formal (lmk_sched_seq, round starts and overruns)
   * - R4-1
     - The loop's frequency-rate integrator held a step per integration, so a clone from a 20 ms source onto a 1 ms target under 3 g ramped the frequency twenty times too fast and lost phase within 17 ms.
     - high
     - The integrator is kept per millisecond and added times the integration length, so a clone or a length change keeps the same acceleration.
     - unit_loop (clone onto 1 ms targets, F moves by A once per ms)
   * - R4-2
     - The code rate is quantized to 2^-32 chip per sample and the first-order DLL carried no fraction, so the noiseless code error settled up to 9 ns off on GLONASS and the 2 ns transmission-time target could not be met.
     - high
     - The DLL output and the aiding keep their fraction, which is committed as a code phase step, and a slow integrator removes the bias of the rounded starting code rate.
     - unit_loop (noiseless code bias 0.27 ns GLONASS, 0.00 ns GPS), the noiseless campaign of make loop-targets. The top-level transmission-time runs of make loop-targets (sim_target_ttime and sim_target_ttime_sigma), and their 34 ms version sim_target_ttime_short in the test list.
   * - R4-3
     - A GLONASS clone target started with the meander already wiped, so bit synchronization found the bit edge at mid-bit and never found a time mark.
     - high
     - Bit synchronization undoes the wipe before it counts sign changes.
     - unit_bsync (a GLONASS slot started like a clone, and one armed by the host with the wipe set)
   * - R4-4
     - The phase-lock detector was seeded by the dumps before the first phase correction, so after a clone it needed up to 25 dumps to rise and missed the 20 ms clone target.
     - medium
     - The averaged powers are seeded by the first tracking dump and averaged faster at first.
     - unit_loop (clone onto 1 ms targets, phase lock on the first tracking dump after the carrier step)
   * - R4-5
     - With the event and error sources always offering, twelve dumps of a phase could take 120 cycles at the record intake, longer than the 64 cycles an engine can hold a dump.
     - medium
     - The dump bus gets at least every other record, so its ready follows its valid within five cycles.
     - make formal (lmk_rec, grant bounds of 5 and 13 cycles), sys_rec_all_sources, track_all48
   * - R4-6
     - A 10 g step drops the phase-lock flag for about 260 ms with the dynamic profile, so "no loss of lock" had no stated meaning.
     - medium
     - Loss of lock is the lost flag, raised when every lock detector stays low for LOSS_TIME, and the dynamic profile's worked values set 500 ms.
     - unit_loop (noiseless 10 g step), the step campaign of make loop-targets
   * - R4-7
     - A search could run on a capture that ended early or on memory never written since reset, and hand over a wrong code phase.
     - medium
     - The snapshot status has a complete bit, set only when a capture runs to its full length, and a search starts only while it is set.
     - unit_acq_design (a capture that loses a block ends without complete, and the next search is refused), sys_reset_snap and sys_reset_search (no complete capture after a reset, search start refused), acq_collide (search start during a capture rejected)
   * - R4-8
     - 2^32 is 16 modulo 20, so bit synchronization slipped 4 ms when the epoch count wrapped.
     - low
     - When a dump's epoch count is below the previous one, the stored bit residue steps by 4 modulo 20, which is exact while a slot's dumps are fewer than 2^31 epochs apart.
     - unit_bsync (GPS and GLONASS slots synchronized before the wrap, mode commits across it), loop_gps_bitsync_wrap
   * - R4-9
     - A host mode update in mid-integration made the loop commit from the short dump into a pending rate channel, so the commit was refused and the loop ran open.
     - low
     - A short dump makes no commit, and its discriminators use its actual length.
     - unit_loop (short dump)
   * - R4-10
     - A slot disabled while its last dump waits in the loop queue gets a refused commit, which raises an error record although nothing is wrong.
     - low
     - None. The refusal is counted and reported as the connections section states, so software can tell it apart by the slot's state.
     - unit_sched (commit for a slot neither armed nor running refused), loop_rearm_queued and sim_loop_rearm_queued (refusals of the disabled slot's queued commits against the model)
   * - R4-11
     - Symbol records were lost without a count when twelve slots ended a batch in one phase.
     - low
     - The symbol record queue holds 64 records in a RAM, more than the worst burst, and an assertion checks that a record never finds it full.
     - unit_bsync (the record sink held off until the queue is full, then held full for 10 ms)
   * - R5-1
     - On the 1 ms pull-in profile the second-order FLL's rate integrator built up during pull-in and decayed by only 0.9953 a millisecond, so after 300 ms the carrier was still 4 to 6 Hz off and phase lock never came.
     - high
     - The FLL is one order below the PLL. At 1 ms it reads a four-quadrant angle while two readings in a row pass an eighth of a cycle, and a pulled-in flag hands the carrier to the PLL after two locked dumps. The loop section states the pull-in range and time.
     - the pull-in campaign of make loop-targets, sim_loop_pull_in of make test-full, loop_pull_in_short, sim_loop_pull_in_short
   * - R5-2
     - At 1 ms the C/N0 estimate read about 31 dB-Hz on noise alone, above the power-lock threshold, so power lock could not report a loss.
     - medium
     - C/N0 comes from the lag-one correlation of the prompt against half the power of its change between dumps, averaged over 32 dumps in the log domain.
     - the C/N0 campaign of make loop-targets, loop_signal_loss_1ms
   * - R5-3
     - The FLL's range test compared negative readings as unsigned, so it took the four-quadrant angle for readings below the bound and every later record of the slot differed from the model.
     - high
     - The readings are compared as signed values.
     - loop_signal_loss_1ms, loop_pull_in_short
   * - R5-4
     - The dump that declared a GPS bit edge was not cut into symbols, so the first symbol record after the switch to 20 ms started one symbol late.
     - medium
     - The declaring dump is cut into symbols with the residue it has just formed, so no symbol is lost at the switch.
     - sim_loop_gps_bitsync_quick, loop_gps_bitsync_wrap, sim_loop_gps_bitsync_short of make test-full, unit_bsync
   * - R5-5
     - With every unit output driven from a flop, the record writer's BREADY rose one cycle after reset, and the first-access test's own write waited on an address it had already handed over.
     - medium
     - BREADY is the last stage of the reset synchronizer. The test looks for AWREADY on the edge that raises AWVALID.
     - sys_init_first_access, sim_sys_init_first_access
   * - R5-6
     - A load read between the two word writes of a rate commit carries the new first word and the old second one.
     - low
     - None in the design, because the load carries the request number copied before the commit toggles it, so the engine applies nothing. The scheduler section states it and the scheduler bench accepts either word until the response.
     - unit_sched with seed 1 in the simulator (make test-one TEST=unit_sched IN_SIMULATOR=1), which the test list does not run
   * - R5-7
     - The record writer's check that consecutive bursts step the sequence number by less than 2^31 fails once 2^31 records are dropped while one waits in the FIFO.
     - low
     - The proof of the record unit uses a ledger of stored and unsent sequence numbers instead, proved for every depth.
     - make formal (lmk_rec)
   * - R5-8
     - A reset in mid-traffic could leave a burst, a half-accepted register write, a capture, a search, queued loop work or a clone behind it.
     - medium
     - No port accepts or issues a transfer in reset, every unit returns to its reset state, and the first access after reset is served.
     - sys_init_first_access (bursts outstanding, address taken without data), sys_reset_snap, sys_reset_search, sys_reset_loop, sys_reset_clone, sim_sys_random_start
   * - LW-1
     - A CW tone 30 dB above the input noise, held at full scale by the AGC: the 4-bit quantization error of the tone (a comb of harmonics that folds across the band) is three times the thermal noise, so the floor rises about 6 dB before any notch loss and a 3 dB loss target could not be met.
     - high
     - At 30 dB the targets are the attenuation at the tone and a C/N0 loss within 1 dB of a floating-point notch fed the same quantized input. The 3 dB loss target applies at 20 dB.
     - track_dfe_tone30 (engaged and 30 dB at the tone within 1 ms, loss against the floating-point notch of py_notch on the same input), track_dfe_tone20 (2.35 dB in the GPS band once software sets the AGC's tone setting at the engage), track_dfe_tone20_default (4.1 dB at a 10 % target with a dead band of 7, where the gain toggles every window)
   * - LW-2
     - A clone of an aided GPS slot (aid 8 kHz, integrator at a 1.5 Hz residual) copied only the integrators, so the target's first update committed 1.5 Hz, a step of 8 kHz, and it did not lock within 20 ms.
     - high
     - A clone copies the source's aiding record, enable flag, LA and AF with the integrators, the copied record belongs to the target's new generation, and messages for an armed slot are taken.
     - aid_clone_roll (clone of an aided slot during the 4 rpm roll, phase lock within 20 ms of the target's start, every record equal to the model's, the target's first commit aided)
   * - LW-3
     - Slot 5, aided on G03, is disabled and armed again on G17. Ten queued G03 messages for slot 5 then pass every check and steer G17 5 kHz off.
     - high
     - An 8-bit aiding generation per slot advances at an arm, a clone onto the slot and the end of a run, every message carries it, and a message of another generation is dropped and counted. The arm makes the slot's record invalid.
     - aid_rearm (ten messages of the old satellite with the old generation and two with the idle one after the arm, all GEN drops, three IDLE drops while disabled, no aid on the new generation until its own messages, every record equal to the model's)
   * - LW-4
     - Blanking ahead of the notch: a section fed zeros on blanked samples rings out the tone at each pulse edge, so a tone notched to 30 dB is suppressed by only about 18 dB under a 10 % pulse train.
     - medium
     - On a blanked sample each section takes its own prediction of the tone as input, so its state carries the tone across the pulse, and its output is forced to zero.
     - track_dfe_tone_pulses (tone 30 dB with the 10 us, 10 % pulse train, attenuation across the pulses against 24 dB), py_notch (the floating-point section with and without the prediction), unit_notch (blank bursts under a tone)
   * - LW-5
     - The slip test of the attitude pairs on the second difference of three TICs: at 4 rpm a 3 m baseline gives about 2 cycles of second difference at 1 s spacing, and uneven or skipped TICs flag a steady pair, so no threshold separates a slip from the roll.
     - medium
     - The change of difference since the pair's previous walk is compared with the trapezoid of the two latched rate differences times the actual spacing, against a programmed threshold.
     - track_att_roll (a planted slip flagged at the next TIC), ``make test-full`` track_att_roll_full (uneven TIC spacing of 0.2 s then 0.1 s and a skipped TIC during the roll, flagging nothing; its last run did not finish, so the case is shown only by unit_att, which runs uneven and skipped TICs over seconds of roll on the unit)
