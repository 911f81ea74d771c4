Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases through it.
A second review of the plan added the cases R2-1 to R2-6, and the cases R3-1 and R3-2 were found by the tests and kept here because they changed the design.
Each row gives the failing case, its severity, the fix and the test or run that covers it.
Test names are those of the test list and can be run alone with ``make test-one TEST=<name>``.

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
     - unit_sched (host contention with loads, stores, fixes and the scrubber), track_dr1_offsets, track_words
   * - DR-2
     - Loop and bit-sync updates shared one shadow, so one writer's fields applied at the other's epoch. The late cutoff was defined two ways.
     - high
     - Two shadow channels with their own target, request and applied numbers and one owner each, an atomic commit, refusal of a commit into a pending channel, and one cutoff, the per-round copy on cycle 190.
     - track_update_epoch (BVALID on round cycles 190 and 191 for all four phases and both bands), track_dr1_offsets, unit_sched (copy-cycle cutoff)
   * - DR-3
     - After reset the context held random data, so most words decoded as uncorrectable and idle slots faulted.
     - high
     - The scheduler writes zero codewords into every word before any slot access is accepted.
     - unit_sched (random start), sys_init_first_access, sys_random_start in the simulator with a random two-state start
   * - DR-4
     - A negative code step on an epoch sample wrapped the chip back and raised the epoch twice, giving a one-sample dump and a 1 ms error.
     - high
     - The code phase is one unwrapped number, steps borrow from the epoch count, an epoch is raised only past the last one raised, and a step is at most one chip.
     - unit_corr (code steps across the wrap), track_code_steps
   * - DR-5
     - A late arm, a running slot after an overrun and a clone of a stopped source each waited forever.
     - medium
     - A late arm is refused and a missed start returns the slot to idle. After an overrun the NCOs advance over the missed blocks. A clone aborts if its source stops.
     - unit_corr (overrun skip, start missed), track_lifecycle, track_dr5_overrun (strobe stuck high for 70 cycles mid-traffic). The clone part waits for the clone.
   * - DR-6
     - A clone inherited a 20 ms integration at an arbitrary epoch and got its first correction after 41 ms.
     - high
     - The clone carries its own initial length and profile and copies the source's bit phase and loop state.
     - not covered yet, the clone is not built
   * - DR-7
     - A GLONASS slot at 20 ms with the meander in place cancelled its own totals.
     - medium
     - The engine wipes the meander once its phase is known, and the loop combines partial and remainder by sign agreement.
     - unit_corr (meander wipe). The loop part is not built yet.
   * - DR-8
     - At 1 ms and 35 dB-Hz noise stepped the ambiguity count, and the loop ended half a cycle off.
     - high
     - Dynamic profile with 5 ms bit-aligned integrations, a discrete-domain third-order filter and the ambiguity count only at 4 ms or more.
     - not covered yet, the loops are not built
   * - DR-9
     - The top level cannot simulate seconds of tracking inside the test budget.
     - medium
     - Short top-level runs for bit-exact results, and long loop runs around the engine model.
     - the short top-level runs exist. The long runs wait for the loops.
   * - DR-10
     - A TIC on the first sample of a GPS block is latched only after the block completes and is processed, later than the plan's bound.
     - low
     - The latch window is four rounds plus the GPS filter latency, and the TIC closes on that bound.
     - unit_corr (TIC on first and last sample), track_tic_dump
   * - R2-1
     - A slot armed with the pull-in profile could not reach the dynamic profile, because the profile was in no shadow channel.
     - high
     - The profile is a field of the mode channel, and every dump carries the profile in effect.
     - unit_corr (mode update with a new profile), track_update_epoch
   * - R2-2
     - A re-armed slot inherited the previous satellite's pending update and queued dumps.
     - high
     - Arming clears both request numbers, the start clears both applied numbers, and a four-bit generation counts arms and is carried in every dump and latch.
     - track_lifecycle
   * - R2-3
     - One slot that stopped before its latch kept its TIC open and every later TIC was skipped.
     - high
     - A TIC closes a fixed time after its sample and its record marks the slots that did not latch.
     - sys_tic, track_lifecycle
   * - R2-4
     - A clone captured just before a code epoch missed the source's epoch, its ms-in-bit step and its update.
     - medium
     - The capture moves to the next write-back when the one-block advance would cross an epoch (tracking section, Clone).
     - not covered yet, the clone is not built
   * - R2-5
     - A TIC just after a backward code step latched the ms-in-bit of the last epoch raised with the code phase of the epoch before, 1 ms off.
     - high
     - The latch reports the ms-in-bit of the current epoch count, one less while behind is set.
     - unit_corr (TIC after a backward step), track_code_steps
   * - R2-6
     - Late write responses after a ring restart advanced the new write index over records that were never written.
     - high
     - A restart completes only after every issued burst has its response. Those responses never move the new index, and their records count as dropped.
     - sys_axi_error and the record proof of the formal flow. sys_rec_restart_drop still reads records of bursts in flight at a restart back after it, which is a listed known issue.
   * - R3-1
     - A master strobe stuck high for 70 cycles shifted the rounds against the block completions for good, and every later round counted a ring overrun and raised the error interrupt although no block was lost.
     - medium
     - A block that completes inside a round waits for the next one, and an overrun is counted only when a waiting block is passed over.
     - track_dr5_overrun, unit_sched (early completion inside a round)
   * - R3-2
     - A host request waiting behind a scrub took the scrub's completion as its own, so a half-word write to an idle slot was answered without reaching the bank.
     - high
     - The shared access's completion goes only to its owner, and only for a valid request within the banks.
     - track_words, unit_sched (host contention)
