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
     - bus block B is taken from the slot's ring and the block decision is made, ``sample_count_i`` is sampled
   * - 1
     - full block index, block start time and TIC match are formed, ``tic_i`` is sampled
   * - 2 to 33
     - NCO step for pairs 0 to 31 (the bus pair of cycle c is stepped on cycle c+2)
   * - 1 to 3
     - skip advance instead of the NCO step, when the decision is a skip
   * - 2 to 33
     - a latch enters the latch output register on the NCO step of its sample, ``latch_o.valid`` from the next cycle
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
They pick round-robin, starting after the last engine served, and take one entry per cycle into a registered output.
An engine's ``ready`` is its grant, which is asserted only when the output register is empty or is being read on the same cycle, so the only combinational path runs from downstream ``ready`` to upstream ``ready``.
Within one phase at most twelve dumps exist, and the arbiter drains them in twelve cycles when the downstream is always ready.

Timing
------

The longest path is the NCO step, which runs two samples in sequence.
Each lane forms the code and carrier sums with and without a rate update side by side from its input state, the sum of the update and the advance as one three-input add, and the late update decision only selects among them, so the pair is about two adder delays deep.
The update targets are compared with the epoch count and its neighbours from one below to two above; lane 1 picks its match by the epoch step of lane 0, and the epoch count after the pair is picked from the counts two below to four above.
The full block index is the high half of the sample count in blocks, less one where the bus block is above its low half, so the TIC compare on cycle 1 follows no full-width subtract.
The sample path has one table lookup and 4-bit by 4-bit products per stage, and the skip uses two 32 x 7 bit products over three spare cycles.
