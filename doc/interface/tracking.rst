Tracking path
=============

Band samples and blocks
-----------------------

Each front end produces a GPS stream at 10 Msps and a GLONASS band stream at 20 Msps.
Band sample n of the GLONASS stream belongs to input sample 2n, and band sample n of the GPS stream to input sample 4n.
The filter delays are compensated in this mapping, so a signal feature at input sample m appears in band sample m/2 or m/4.
Input samples are counted from 0 at the first master strobe after reset.

Block b of a band holds band samples 64b to 64b+63.
Block indices on the ring buses and in the slot context are taken modulo 2^16, and every comparison of two block indices uses the signed 16-bit difference.

Rounds and phases
-----------------

A round is 256 cycles. Cycle 0 of a round is the cycle in which the scheduler sees the completion of a GLONASS block (the exact cycle relative to the master strobe is given in the front-end section).
If a GLONASS block completes while a round is running, the block waits, and the next round starts on the cycle after the running one ends.
A ring overrun is counted, and the error interrupt raised, for every GLONASS block that no round replays.
The rings take their newest block on cycle 0 of a round, a block completing in that cycle included, so a block is passed over when no round starts from the cycle of its completion up to the cycle before the next block completes.
A block completing on cycle 0 of the round begun for a waiting block thus passes over that block, unless the waiting block completed on cycle 0 of the round before, which replayed it, and a second block completing in a round passes over nothing when the first completed on cycle 0.
A strobe burst can therefore shift the rounds against the block completions for good without any overrun, as long as no block is passed over.

If no GLONASS block has completed when a round ends, the round timing rests on cycle 63 of phase 3 until the next round starts, and nothing is replayed meanwhile.

A round has four phases of 64 cycles.
Cycle c of phase p is cycle 64p + c of the round.
Slot s is served by engine s mod 12 in phase s div 12.

In cycles 0 to 31 of every phase, each of the eight ring buses carries pair c of the block that was the newest complete block of its ring on cycle 0 of the round: band sample 2c in lane 0 and 2c+1 in lane 1.
A GPS ring completes a block every second round, so in the other rounds its bus repeats a block that its slots have already processed, and they skip it.

An engine receives the context of its next slot on cycle 12 of the phase before the one in which it serves that slot (for phase 0, cycle 12 of phase 3 of the previous round).
The scheduler takes the lifecycle decisions for the slot (disable, faults) at that load.
The engine writes the slot's state words back after the block, before cycle 12 of the next phase.

Request numbers and the copy cycle
----------------------------------

Each slot has two shadow channels, rate and mode, and each channel has a one-bit request number in the scheduler and a one-bit applied number in the slot's CTRL word.
A channel is pending while the two differ.

On the rising edge that ends cycle 189 of every round the scheduler copies the request numbers of all 48 slots.
Every load of the next round uses that copy.
A host commit is included in the copy taken on cycle 190 if its write response (BVALID) is first asserted on cycle 190 of that round or earlier.

A commit is refused (SLVERR, and the slot's refused flag) if the channel is pending, if the slot is neither armed nor running, or if the channel is owned by hardware (param.rate_hw or param.mode_hw set).

Slot lifecycle
--------------

A slot is idle, armed, running or faulted.
While a slot is idle or faulted the host may write its parameter and state words.
Shadow words are written only by a commit.

Arming
  The host writes the PARAM word and the state words CARR, RATES, CODE and CTRL, then writes ARM.
  The state describes the slot at the first sample of its start block.
  Of CTRL the engine takes chip, ms_in_bit, int_len, spacing, partial, wipe and profile, and ignores the other fields.
  Its dump_cnt and part_cnt read back as written until the slot's first epoch sample loads them.
  The arm is refused with SLVERR if the slot is neither idle nor faulted (a faulted slot is accepted once its fault record is written), if a parameter is invalid (GPS PRN outside 1 to 37, int_len outside 1 to 20, partial not below int_len, ms_in_bit above 19, chip not below the code length), or if the start block is not at least two blocks of its band after the newest complete block of that band.
  An arm of an idle or faulted slot clears the three shadow words, even when it is refused, so a shadow word with an uncorrectable error can be repaired.
  An accepted arm increments the slot's four-bit generation, clears both request numbers and sets the state to armed.

Start
  When the engine meets a bus block equal to the start block, the slot becomes running and the block is processed.
  The engine clears behind, started, invalid and both applied numbers, sets first, and takes the epoch count as the last epoch raised.
  If the bus block is already past the start block, the slot returns to idle, with the start-missed flag and a status record.

Disable
  A disable of an armed or running slot whose BVALID is first asserted on or before cycle 12 of the phase before the slot's own takes effect at that phase's load, and a later one at the next.
  The slot processes no further samples, its accumulators are discarded, it returns to idle and one status record (DISABLED) is written.
  A disable of an idle slot does nothing.

Faults
  A double-bit error in any word loaded for a slot, or found by the scrubber, puts the slot in the faulted state, writes a status record (FAULT) and raises the error interrupt.
  The host leaves the faulted state by rewriting the words and arming again.

Block processing
----------------

For a running slot the engine compares the bus block B with the slot's next_block.

* B before next_block: the block was processed already, and nothing happens.
* B equal to next_block: the block is processed as below, and next_block becomes B+1.
* B after next_block by k blocks (an overrun), with k at most 64: the engine advances the carrier and code phases over the k missed blocks and block B itself (64(k+1) samples, each rate times the count), sets next_block to B+1, stops the running integration (started cleared, invalid set) and reports the skip. Updates whose targets were passed become late. The advance crosses at most one code epoch. If it crosses one, the epoch is raised (ms_in_bit increments) without a dump.
* B after next_block by more than 64 blocks: the slot is faulted with a status record (RESYNC_LOST).

Per-sample rule
---------------

The slot state is the carrier phase (cycles and a 32-bit fraction, handled as one 64-bit number), the signed carrier rate, the code phase (epoch count, chip and 32-bit fraction, handled as one unwrapped number), the code rate, the last epoch raised and the counters in CTRL.
The last epoch raised is the epoch count plus behind, except while an epoch is pending as described next.
When the last sample of a block carries the code phase into the next epoch, that epoch is raised on the first sample of the next block.
The engine keeps this pending epoch in a per-slot bit of its own, beside the accumulators, because the CTRL word has no room for it.
Between the two blocks the last epoch raised is therefore one below the epoch count.
A host read of the CODE and CTRL words in that interval shows the new epoch count, chip 0, a code fraction below the code rate and behind clear.
The counters in CTRL (ms_in_bit, dump_cnt and part_cnt) still belong to the last epoch raised, so the ms-in-bit of the epoch count shown is ms_in_bit + 1 modulo 20, not the value that step 4 gives for these words.
The words do not show whether an epoch is pending.
Samples 0 to 63 of a block are taken in order.
For each sample the engine does the following.

1. Epoch test. If the epoch count is above the last epoch raised, the sample is an epoch sample: the last epoch raised becomes the epoch count and ms_in_bit steps by one modulo 20.
2. On an epoch sample of a slot that is integrating (started set):

   * dump_cnt decrements. If part_cnt is not zero it decrements, and when it reaches zero the partial takes the totals so far.
   * If dump_cnt reached zero, the totals so far are dumped, the totals clear, and a new integration starts with dump_cnt = int_len and part_cnt = partial.

   On the first epoch sample after start or after a skip (started clear), started is set, the totals clear and the integration starts the same way. Samples before it are discarded.
3. Updates on an epoch sample whose new epoch count equals a pending update's target:

   * Mode: int_len, spacing, partial, wipe and profile are replaced, and ms_in_bit is loaded from the update if its align bit is set. If the running integration did not end on this sample it is dumped here with the short flag. The integration that starts on this sample uses the new fields.
   * Rate: the carrier and code rates are replaced. The carrier phase step (2^-16 cycle units) and the code phase step (2^-15 chip units, at most one chip either way) are added to the phases. A negative code step that borrows from the epoch count sets behind, so the epoch is not raised a second time.
   * The channel's applied number takes the request number.

   An update whose target is not above the last epoch raised when the block starts is late: it is dropped, its applied number takes the request number, the late counter increments, the slot's late flag is set and the tracking interrupt is raised.
4. Correlation, while integrating. The carrier index k is bits 31 to 27 of the carrier fraction. The sample (I, Q) is rotated to

   I' = I cos_t(k) + Q sin_t(k), Q' = Q cos_t(k) - I sin_t(k),

   with cos_t(k) = round(6 cos(2 pi k / 32)) and sin_t(k) = round(6 sin(2 pi k / 32)), rounding half away from zero.
   If wipe is set on a GLONASS slot and the ms-in-bit of the current epoch count is 10 or more, I' and Q' are negated.
   The ms-in-bit of the current epoch count is ms_in_bit, or ms_in_bit - 1 modulo 20 while behind is set.
   With the code position x = chip + fraction and the tap offset d = spacing/8 chip (spacing 0 means 1 chip), the prompt chip is floor(x), the early chip floor(x + d) and the late chip floor(x - d), all taken modulo the code length.
   A code bit of 0 counts +1 and a bit of 1 counts -1. Each of E, P and L adds its sign times I' and Q' into its totals.
5. Advance. The carrier phase adds the sign-extended carrier rate. The code fraction adds the code rate, carries into the chip, and the chip wraps from the code length to 0 with a carry into the epoch count.

The totals are 32-bit two's complement and cannot overflow: I' and Q' are at most 96 in magnitude, and 20 ms of GLONASS are 400,000 samples.
The code rate must not exceed 0.15 chip per band sample (644,245,094 in 2^-32 chip), so a block and a one-chip code step stay inside the engine's 16-chip code window.
A dump carries the totals, the partial (zero with partial_valid clear when none was taken), the epoch count and the input sample of the epoch sample, the rates in effect after any update on that sample, the applied numbers after that sample, the integration length and profile of the integration that ended, the generation and the flags.
A status record (disable, missed start, fault, lost resynchronization) carries the epoch count of the slot's context as it was loaded for the block, and the first input sample of that block.
The dump leaves the engine after the slot's state has been written back.

Measurement latch
-----------------

While a TIC at input sample T is active, every engine that processes a block of a running slot holding band sample T/2 (GLONASS) or T/4 (GPS) latches the slot on that sample, after steps 1 to 3 and before step 5.
The latch holds the epoch count, chip, code fraction, the ms-in-bit of the current epoch count, the carrier cycles and fraction, and both rates.
Every slot latches on the same input sample, so the skew between slots is zero.

Clone
-----

A clone starts a second slot (the target) on the signal that a running slot (the source) tracks, on another antenna and with software-given offsets.
The request names the source and target slots, the target antenna, a signed code phase offset (2^-16 chip), a signed carrier phase offset (2^-32 cycle), a signed carrier frequency offset (2^-32 cycle per sample) and the target's initial integration length and loop profile.
The source is only read, so it is never disturbed, even in the middle of an integration.

Request checks
  The clone is rejected, and nothing is written, if the source or target number is 48 or more, if source and target are the same slot, if the integration length is outside 1 to 20, if the code offset is more than one chip either way (outside -65,536 to 65,536), or if the target is busy (armed, running, or faulted with its fault record not yet written).
  Otherwise it is aborted if the source is not running.

Capture
  The source's state words are captured from its next write-back, the state at the first sample of block n = next_block (n = b + 1 after the last block b that it processed).
  Every store with write set is a write-back, including the store for a bus block that the source has already processed, which carries the words as loaded.
  A GPS bus repeats its block in every second round, so the capture of a GPS source can come one round before block n is processed.
  A write-back is postponed to the source's following one when the engine reports the pending epoch of its code word (the store's pending bit), or when advancing the code phase by 64 times the code rate would reach the next epoch, that is when chip x 2^32 + fraction + 64 x code_rate >= L x 2^32 with L the code length of the source's band.
  Block n then holds no epoch sample of the source, so neither an epoch nor an update of the source falls into it, and the rates are constant over it.
  The clone is aborted if the source stops being running (disable, fault, lost resynchronization) before the capture.

Target words
  The target starts at block n + 1 (b + 2), one block after the captured state, so its words describe the first sample of that block.
  With x = chip x 2^32 + fraction, the code position is advanced and offset as one unwrapped number, x' = x + 64 x code_rate + 65,536 x code_offset.
  If x' is negative the epoch count borrows one and x' gains L x 2^32, and if x' is L x 2^32 or more the epoch count carries one and x' loses L x 2^32.
  The carrier phase (cycles and fraction as one 64-bit number) becomes phase + 64 x carr_rate + carr_offset, with the rate and offset sign-extended and the sum taken modulo 2^64.

  .. list-table::
     :header-rows: 1

     * - Word
       - Content
     * - PARAM
       - the source's band, PRN, fdma, rate_hw and mode_hw, the requested antenna and profile, start_block n + 1, reserved bits zero
     * - CARR
       - the advanced and offset carrier phase
     * - RATES
       - the source's code rate, and its carrier rate plus the frequency offset modulo 2^32
     * - CODE
       - the epoch count after any borrow or carry, and the fraction of x'
     * - CTRL
       - next_block n + 1, chip of x', ms_in_bit as below, the source's spacing and wipe, the requested int_len and profile, first set, all else zero (partial, counters, behind, started, invalid and both applied numbers)
     * - RATE_A, RATE_B, MODE
       - zero

  The target starts like an armed slot, with its epoch count taken as the last epoch raised.
  Its ms_in_bit is therefore the ms-in-bit of its own epoch count, (m + e_t - e_s - behind) modulo 20, with m, e_s and behind from the source's captured CTRL and CODE words and e_t the target's epoch count.
  A borrow thus gives the target the ms-in-bit of the epoch before, exactly as behind does for a backward code step, and the target raises the source's epoch when its own code phase reaches it, so its epoch count never jumps and its first epoch is one of the source's.
  The first flag makes the loops initialize the target's carrier phase from its first dump.

Target lifecycle
  When the target's words are written it is armed as by an ARM: its generation increments, both request numbers, applied numbers and copies are cleared, and rate_hw and mode_hw are taken from its new PARAM word.
  The loops are told of the clone when the words are written, and they copy the source's frequency and frequency-rate integrators to the target and add the frequency offset to the frequency integrator.
  Units that queue dumps discard those of an older generation, so no update or dump of the slot's previous use acts on the new signal.
  The target then starts at block n + 1 like any armed slot, and it misses its start (returns to idle with the start-missed flag) if that block has already been processed when it is first loaded.
