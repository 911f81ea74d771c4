Correlator engine
=================

Each of the twelve engines serves one slot per phase, slot 12p + e in phase p for engine e.
The engine follows the per-sample rule of the tracking path specification two samples a cycle, lane 0 first.
It keeps two context buffers: the active one, which holds the slot being served, and the next one, which is filled by the load on cycle 12.
The next buffer becomes active on cycle 63 of the phase.

We process a block in three pipeline steps after the bus.
The NCO step applies the whole rule for both lanes in one cycle (lane 1 sees the state after lane 0, including an update and the advance).
The rotation step looks up the carrier table and forms I' and Q' and the tap signs.
The accumulate step adds both lanes into the slot's totals and takes dump and partial snapshots at the epoch sample.
The meander wipe is applied by flipping the three tap signs, which is the same as negating I' and Q'.

The engine is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``lmk_corr``
     - round time, context buffers, code window request, sample pairs, sample path and store
   * - ``lmk_corr_block``
     - block decision, full block index and TIC match, skip advance
   * - ``lmk_corr_nco``
     - NCO and counter state, late rule at the load, update targets, the two lanes
   * - ``lmk_corr_code``
     - code fraction sums of both lanes, each the fraction plus a constant of the block
   * - ``lmk_corr_carr``
     - carrier sums of both lanes from the state at the start of the pair
   * - ``lmk_corr_step``
     - one sample of the per-sample rule
   * - ``lmk_corr_lane``, ``lmk_corr_table``
     - carrier wipe-off and tap signs of one sample
   * - ``lmk_corr_acc``
     - totals and partials of the four slots
   * - ``lmk_corr_stage``
     - dump staging and the measurement latch

Phase timing
------------

All cycles below are cycles of the phase given by ``time_i``.
A signal "on cycle c" is asserted while ``time_i.cycle`` equals c and is sampled at the rising edge that ends that cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 12 of phase p-1
     - ``load_i`` pulse for the slot of phase p
   * - 13 of phase p-1
     - ``cgen_req_o`` asserted and held until ``cgen_gnt_i``, for an armed or running slot that is neither disabled nor faulted
   * - before 63 of phase p-1
     - ``cgen_rsp_i`` must arrive (checked by an assertion when the block is processed)
   * - 63 of phase p-1
     - next buffer becomes active
   * - 0
     - bus block B is taken from the slot's ring and ``sample_count_i`` is sampled
   * - 1
     - the block decision is made and the slot's context enters the NCO state, the full block index is formed, ``tic_i`` is sampled
   * - 2
     - TIC match, a status record is staged
   * - 3 to 34
     - NCO step for pairs 0 to 31 (the bus pair of cycle c is stepped on cycle c+3)
   * - 2 to 14
     - skip advance instead of the NCO step, when the decision is a skip (products on cycles 3 to 10, sums on 11 and 12, advance on 13, raise on 14)
   * - 4 to 35
     - a latch enters the latch output register one cycle after the NCO step of its sample, ``latch_o.valid`` from the next cycle
   * - 48 (``STORE_CYCLE``)
     - ``store_o`` pulse, one per served phase that had a load
   * - 49 (``DUMP_CYCLE``)
     - a dump or status record of the block appears on ``dump_o``

``STORE_CYCLE`` and ``DUMP_CYCLE`` are defined in the engine package.
The dump of a block is staged until the store has been sent and then moves to the output register, so the output register has 64 cycles to drain before the next block's dump arrives.
Both the dump and the latch output registers hold ``valid`` and the payload until ``ready``.

Each timed action fires once when ``time_i`` first shows its cycle.
Between rounds the scheduler may hold ``time_i`` at one value, and nothing repeats.
The bus pair is taken from the bus of ring 2 x antenna + band of the active slot whether or not ``valid`` is set, so the bus must carry pair c on cycle c.

Store
-----

A store is sent for every load.
``write`` is set when the slot was armed or running and is still so after the block (waiting, processed, started or skipped).
It is clear for an idle or faulted load and for a block that ends the slot (disable, missed start, resync lost, fault report), and the state words are then undefined.

.. list-table::
   :header-rows: 1

   * - Decision at cycle 0
     - Store
     - Dump output
   * - waiting (B before next_block or start block)
     - write, words as loaded
     - none
   * - processed or started
     - write, ``started`` event on a start
     - at most one dump
   * - skip (1 to 64 blocks)
     - write, ``skipped`` event
     - none
   * - disable of an armed or running slot
     - ``stopped``
     - status DISABLED
   * - start block already passed
     - ``stopped``, ``start_missed``
     - status START_MISSED
   * - more than 64 blocks missed
     - ``resync_lost``
     - status RESYNC_LOST
   * - fault report
     - no event
     - status FAULT

A status record carries the slot, generation, band and, as ``sample_time``, the input sample of the first sample of bus block B.
All other fields are zero.
A start writes no status record, because the store's ``started`` event reports it.

Engine-local state
------------------

Totals, partials and the partial-valid flag of the four slots stay in the engine, as does one more bit per slot, called ahead.
Ahead is set when the advance of the last sample of a block carried the epoch count one above the last epoch raised, so the first sample of the next block is an epoch sample.
The CTRL word can only express the opposite case (behind), so the engine keeps this bit itself.
All four are cleared by a start and by every status record.
The store shows ahead in ``store_o.pending`` for a written-back slot, so the scheduler knows that the code word it receives holds an epoch that the next block raises.

Dump contents
-------------

Besides the fields of the tracking path specification a dump carries ``setting``.
Its ``rate_hw``, ``mode_hw`` and ``fdma`` come from the parameter word of the active context.
``ms_in_bit`` is the value after the epoch test of the dump's epoch sample, before an update with the align bit reloads it.
``int_len``, ``spacing``, ``partial``, ``wipe`` and ``profile`` are those after the updates of the epoch sample, which is the mode of the integration that starts there.
A status record carries ``setting`` as zero.

Rules chosen where the tracking path leaves a choice
-----------------------------------------------------

- ``first`` and ``invalid`` are reported in the next dump (normal or short) and cleared by it.
- A mode update on the epoch sample that starts an integration (the first epoch after start or after a skip, or an epoch that ended an integration by its counter) closes nothing, and the new integration uses the new fields.
- ``int_len`` and ``profile`` of a dump are those of the integration that ended.
- Target comparisons (late rule) use the signed 32-bit difference of the target and the last epoch raised, as block indices do.
- After a skip the late rule uses the last epoch raised after the advance, so a target raised during the skip is late.
- A TIC on a skipped block is not latched, because that block is not processed.

Output arbiters
---------------

Two instances of ``lmk_hold_arb``, one for dumps and one for latches, merge the twelve engine outputs onto one bus each.
They pick round-robin, starting after the last engine served, and take one entry per cycle into a two-entry output queue whose head drives the bus.
An engine's ``ready`` is its grant, which leaves a flop: the pick of one cycle, among the engines that offer an entry and are not being taken, is granted in the next cycle, and only for a cycle in which the queue has room whatever the downstream ``ready`` does.
An entry is therefore taken at the earliest in the cycle after its ``valid`` rises, and no combinational path runs through the arbiter.
Within one phase at most twelve dumps exist, and the arbiter drains them in thirteen cycles when the downstream is always ready.

Timing
------

Whole-design synthesis times the engine's paths with longer wires than the synthesis of the engine alone, so no full-width carry chain follows another within a cycle, and the wide adders take their carries across bytes by select.

- The bus block and the sample count are registered on cycle 0, the decision and the full block index follow on cycle 1, and the TIC compare on cycle 2. The high half of the full block index is decremented in three 16-bit pieces, whose borrows come from zero flags taken on cycle 0. The sample pairs wait one cycle more to match.
- The code sums of a pair, with their carries into the chip, are registered on the cycle before the pair. During a block they are formed for each outcome of the running pair (no rate update, an update on lane 0, an update on lane 1) and the outcome selects among them. Each is the fraction plus a constant of the block (a sum of multiples of the code rates and the step), and the constants are formed from the active context on cycles 0 and 1.
- The carrier sums of both lanes are taken from the state at the start of the pair, lane 1 as one multi-operand add. They cover the fraction and a change of the cycle count of at most three either way. The cycle count itself is brought up to date on the next cycle, and the latch adds the same change.
- The epoch counts from two below to four above the state, and the chips from one below to two above it with their neighbours, are formed beside the pair. Lane 1 and the state after the pair pick from them by the epoch and chip steps of lane 0.
- The update targets less 0 to 3, and the late rule's three outcomes, are registered with the context swap.
- The measurement latch registers the lane state of its sample first and formats it a cycle later.
- The accumulator registers the signed tap terms of both lanes and their sum a cycle ahead, so its own cycle adds one of them to the total.
- The skip forms its products by shift and add over the seven bits of the block count, one 32-bit half of each carrier sum per step, then the chip sum, the advance and the raise, thirteen cycles in all.
