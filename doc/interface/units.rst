Connections between units
=========================

The loops, bit synchronization, the snapshot, the search and the clone meet the tracking path at a few internal buses.
We fix these here so that each unit can be built and modelled on its own.
The types are in the packages (``lmk_pkg``, ``lmk_ctx_pkg``, ``lmk_cfg_pkg`` and ``lmk_rec_pkg``).

Dump bus
--------

The dump arbiter offers one dump per cycle to the record unit, which sets the ready.
The loops and bit synchronization observe every transfer (``valid`` and ``ready`` high together) and never hold the bus.
Each unit queues what it needs, so a burst of twelve dumps in twelve cycles is taken whole.

Besides the totals and partials a dump carries ``setting`` (``dump_slot_t``), which the engine fills from the slot's parameter word and CTRL word on the dump's epoch sample:

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - rate_hw, mode_hw, fdma
     - from the parameter word
   * - ms_in_bit
     - the ms-in-bit of the dump's epoch (the value after step 1 of the per-sample rule)
   * - int_len, spacing, partial, wipe, profile
     - the mode in effect for the integration that starts on the dump's epoch, after any mode update applied on it

The fields ``int_len`` and ``profile`` of the dump itself keep describing the integration that ended.
A status dump carries ``setting`` as zero.

Hardware commits
----------------

The loops own the rate channel of a slot whose ``rate_hw`` is set, and bit synchronization owns the mode channel of a slot whose ``mode_hw`` is set.
Each has a commit port into the scheduler (``rate_commit_t`` and ``mode_commit_t``, valid held until ready) and receives one ``commit_rsp_t`` pulse per accepted commit.
The scheduler serves the two ports and the host port one at a time, and the order is free.

A hardware commit is refused when any of these holds:

* the generation in the commit is not the slot's current generation,
* the slot is neither armed nor running,
* the channel is pending,
* the channel is not owned by hardware for that slot.

A refused commit changes nothing, sets the slot's refused flag and pulses error code 8 (``ERR_COMMIT_REFUSED``) into the record unit.
An accepted commit writes the channel's shadow words and advances its request number on the edge on which the response pulses, exactly as a host commit does.
It is therefore included in the copy taken at the end of round cycle 189 if its response pulses on cycle 189 or earlier.

Clone
-----

The register block passes the clone registers to the scheduler as ``clone_req_t``, with a one-cycle ``start``, and shows ``clone_status_t`` in CLONE_STATUS.
When the scheduler has written the target's words it pulses ``clone_event_t`` to the loops, before the target's first load and at least one code epoch before its first dump (the scheduler section gives the cycle).
The loops copy the source's frequency and frequency-rate integrators to the target and add ``freq_offset`` to the frequency integrator.
The engine's ``store_o.pending`` bit tells the scheduler that the written-back code word holds an epoch that the next block raises, so the capture treats that write-back like one whose advance crosses an epoch.

Aiding intake
-------------

The aiding intake, lmk_aid, reads the scheduler's ``slot_status_o`` and a per-slot vector ``slot_rate_hw_o``, the ``rate_hw`` bit that the scheduler took at the slot's last arm or clone.
It drives three signals into the loops:

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - Content
   * - ``aid_wr``, ``aid_wr_ready``
     - ``aid_wr_t``, logic
     - drain port, one message that passed the checks, valid held until ready
   * - ``aid_gen``
     - logic [47:0][7:0]
     - aiding generation of every slot, from registers
   * - ``aid_cfg``
     - ``aid_cfg_t``
     - AID_CTRL from the register block

The scheduler shows a clone target's new generation and armed state in the cycle in which it pulses ``clone_event_t``, so the target's aiding generation has advanced on the edge that ends that cycle.
The loops write the target no earlier than three cycles after the event, and the copied record therefore takes the new generation.
An assertion at the top checks that the event and the target's status agree.

Slot window registers of the loops and bit synchronization
----------------------------------------------------------

Offsets 0x50 to 0x6C of a slot window belong to the loops (word w at 0x50 + 4w) and offsets 0x70 to 0x7C to bit synchronization (word w at 0x70 + 4w).
The register block forwards an access there as ``unit_req_t`` to the owning unit and answers after the unit's ``unit_rsp_t`` pulse, like a scheduler access.
An error in the response turns into SLVERR.
The contents are given in the loop and bit synchronization sections.

Snapshot memory
---------------

The snapshot unit holds the two 2048 by 64-bit macros and gives the search one read port.
Sample k of a capture is bits 4(k mod 16) + 3 to 4(k mod 16) of word k div 16, with I in the low two bits.
A capture start while a search runs, or a search start while a capture runs, is rejected and sets the rejected status bit of the request's own unit.
The search takes code windows from port 12 of the code generator.

Records
-------

The record unit takes two more record sources in its rotation: symbol records of bit synchronization and search records.
Both use the valid and ready handshake of the timebase source.
Error codes 7 (``ERR_LOOP_OVERFLOW``, a dump dropped by the loop queue) and 8 (``ERR_COMMIT_REFUSED``) join the error latch.

Interrupt sources
-----------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
     - Line
   * - 3
     - SEARCH
     - search done
     - 1
   * - 6
     - LOCK
     - lock lost for the programmed time on any slot
     - 2
   * - 15
     - SNAP
     - capture done
     - 1
   * - 16
     - CLONE
     - clone done, aborted or rejected
     - 2
   * - 17
     - SYNC
     - bit synchronization or a time mark found on any slot
     - 2
